// Saturating event counter of a register block, cleared by a write
module ashl_reg_counter #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned AMOUNT_W = 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [AMOUNT_W-1:0] amount_i,
    input  logic                clear_i,
    output logic [   WIDTH-1:0] count_o
);

  if (AMOUNT_W > WIDTH) begin : g_amount_fit
    $error("ashl_reg_counter: AMOUNT_W is wider than the counter");
  end

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_d;

  // A single event steps the count and stops at the top. A wider amount takes
  // a saturating add.
  if (AMOUNT_W == 1) begin : g_step
    assign count_d = (amount_i != '0 && count_q != '1) ? count_q + 1'b1 : count_q;
  end else begin : g_add
    logic [WIDTH:0] sum;

    assign sum = {1'b0, count_q} + (WIDTH + 1)'(amount_i);
    assign count_d = sum[WIDTH] ? '1 : sum[WIDTH-1:0];
  end

  // A clear that meets an increment keeps the increment, so no event is lost.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= WIDTH'(amount_i);
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

endmodule
