// Interrupt status, enable and line of a register block. The line is a flop
// that takes the status and enable as they are about to be held, so a write in
// cycle A + 1 changes irq_o from A + 2.
module ashl_reg_irq #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] SOURCES = '1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] event_i,
    input  logic             status_write_i,
    input  logic             enable_write_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] status_o,
    output logic [WIDTH-1:0] enable_o,
    output logic             irq_o
);

  logic [WIDTH-1:0] status_d;
  logic [WIDTH-1:0] enable_q;
  logic [WIDTH-1:0] enable_d;
  logic             irq_q;

  ashl_reg_w1c #(
      .WIDTH(WIDTH)
  ) u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_i      (event_i & SOURCES),
      .clear_i      (status_write_i),
      .clear_mask_i (wdata_i),
      .status_o     (status_o),
      .status_next_o(status_d)
  );

  // Enable bits of unused sources stay clear
  assign enable_d = enable_write_i ? wdata_i & SOURCES : enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      enable_q <= enable_d;
      irq_q    <= |(status_d & enable_d);
    end
  end

  assign enable_o = enable_q;
  assign irq_o = irq_q;

endmodule
