// Model store port of a register block. A forwarded access reaches the model
// store in the cycle after it is judged. A STATUS read asks for SWAP_STATUS,
// and we add the sequencer and soft reset bits when the answer comes.
module ashl_reg_model_port
  import ashl_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       write_i,
    input  logic                      [AXI_ADDR_W-1:0] write_addr_i,
    input  logic                      [AXI_DATA_W-1:0] write_data_i,
    input  logic                                       read_i,
    input  logic                      [AXI_ADDR_W-1:0] read_addr_i,
    input  logic                                       seq_locked_i,
    input  logic                                       in_soft_reset_i,
           ashl_model_request_if.regs                  model_request,
    output logic                      [AXI_DATA_W-1:0] read_data_o
);

  logic model_req_q;
  logic model_we_q;
  logic [AXI_ADDR_W-1:0] model_addr_q;
  logic [AXI_DATA_W-1:0] model_wdata_q;
  logic status_read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_req_q   <= 1'b0;
      model_we_q    <= 1'b0;
      model_addr_q  <= '0;
      model_wdata_q <= '0;
      status_read_q <= 1'b0;
    end else begin
      model_req_q <= 1'b0;
      if (write_i) begin
        model_req_q   <= 1'b1;
        model_we_q    <= 1'b1;
        model_addr_q  <= write_addr_i;
        model_wdata_q <= write_data_i;
        status_read_q <= 1'b0;
      end else if (read_i) begin
        model_req_q   <= 1'b1;
        model_we_q    <= 1'b0;
        model_addr_q  <= read_addr_i == REG_STATUS ? REG_SWAP_STATUS : read_addr_i;
        model_wdata_q <= '0;
        status_read_q <= read_addr_i == REG_STATUS;
      end
    end
  end

  assign model_request.req = model_req_q;
  assign model_request.we = model_we_q;
  assign model_request.addr = model_addr_q;
  assign model_request.wdata = model_wdata_q;

  // STATUS bits 2 to 4 are SWAP_STATUS bits 0 to 2
  assign read_data_o = status_read_q ?
      {27'd0, model_request.rdata[2:0], in_soft_reset_i, seq_locked_i} : model_request.rdata;

endmodule
