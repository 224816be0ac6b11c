// CTRL of a register block: SOFT_RESET, RELOCK and the datapath reset. RELOCK
// holds the datapath in reset for one cycle and is ignored while SOFT_RESET is
// already 1, and a hardware reset leaves the datapath in soft reset.
module ashl_reg_ctrl (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       write_i,
    input  logic [1:0] wdata_i,
    output logic       soft_reset_o,
    output logic       in_soft_reset_o,
    output logic       dp_rst_no
);

  logic soft_reset_q;
  logic soft_reset_d;
  logic relock_d;
  logic in_soft_reset_q;
  logic dp_rst_nq;

  always_comb begin
    soft_reset_d = soft_reset_q;
    relock_d = 1'b0;
    if (write_i) begin
      soft_reset_d = wdata_i[0];
      relock_d = wdata_i[1] && !soft_reset_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      soft_reset_q    <= 1'b1;
      in_soft_reset_q <= 1'b1;
      dp_rst_nq       <= 1'b0;
    end else begin
      soft_reset_q    <= soft_reset_d;
      in_soft_reset_q <= soft_reset_d || relock_d;
      dp_rst_nq       <= !(soft_reset_d || relock_d);
    end
  end

  assign soft_reset_o = soft_reset_q;
  assign in_soft_reset_o = in_soft_reset_q;
  assign dp_rst_no = dp_rst_nq;

endmodule
