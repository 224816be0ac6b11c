// Sticky status bits of a register block, set by events and cleared by writing 1
module ashl_reg_w1c #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] event_i,
    input  logic             clear_i,
    input  logic [WIDTH-1:0] clear_mask_i,
    output logic [WIDTH-1:0] status_o,
    output logic [WIDTH-1:0] status_next_o
);

  logic [WIDTH-1:0] status_q;
  logic [WIDTH-1:0] status_d;

  // An event in the clearing cycle wins, so its bit stays set.
  always_comb begin
    status_d = status_q;
    if (clear_i) status_d = status_q & ~clear_mask_i;
    status_d = status_d | event_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  assign status_o = status_q;
  assign status_next_o = status_d;

endmodule
