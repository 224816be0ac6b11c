// One Horner step over two cycles
module ashl_xform_mac
  import ashl_pkg::*;
(
    input  logic                         clk_i,
    input  logic signed [    COEF_W-1:0] p_i,
    input  logic signed [HORNER_S_W-1:0] s_i,
    input  logic signed [    COEF_W-1:0] coef_i,
    output logic signed [    COEF_W-1:0] p_o
);

  localparam int unsigned PROD_W = COEF_W + HORNER_S_W;
  localparam int unsigned S_LOW_W = HORNER_S_W / 2;
  localparam int unsigned PART_LOW_W = COEF_W + S_LOW_W;
  localparam int unsigned PART_HIGH_W = PROD_W - S_LOW_W;
  localparam int unsigned ROUND_SHIFT = 17;
  localparam int unsigned HIGH_W = PROD_W - ROUND_SHIFT + 1;
  localparam int unsigned TOTAL_W = HIGH_W + 1;
  localparam logic signed [COEF_W-1:0] CoefMax = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam logic signed [COEF_W-1:0] CoefMin = {1'b1, {(COEF_W - 1) {1'b0}}};

  logic signed [ PART_LOW_W-1:0] part_low_q;
  logic signed [PART_HIGH_W-1:0] part_high_q;
  // The low product bits and the rounding bit never reach the result.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [     PROD_W-1:0] product;
  logic signed [    TOTAL_W-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    TOTAL_W-2:0] rounded;
  logic signed [     COEF_W-1:0] p_d;

  // Partial products
  // We split s at bit 9 and register both 20 x 9 products, so the join moves
  // into the second cycle. The whole 20 x 18 multiply in one cycle left the
  // transform too little slack for wires.
  always_ff @(posedge clk_i) begin
    part_low_q  <= p_i * $signed({1'b0, s_i[S_LOW_W-1:0]});
    part_high_q <= p_i * $signed(s_i[HORNER_S_W-1:S_LOW_W]);
  end

  // Join, round, add, saturate
  // The rounding constant 2**16 and the coefficient (times 2**17) leave the
  // low 16 product bits untouched, so we add only from bit 16 upwards and
  // drop bit 16 afterwards. This is one 23-bit add instead of two.
  assign product = (PROD_W'(part_high_q) <<< S_LOW_W) + PROD_W'(part_low_q);

  assign total = TOTAL_W'($signed(
      product[PROD_W-1:ROUND_SHIFT-1]
  )) + TOTAL_W'($signed(
      {coef_i, 1'b1}
  ));
  assign rounded = total[TOTAL_W-1:1];

  always_comb begin
    p_d = rounded[COEF_W-1:0];
    if (rounded > (TOTAL_W - 1)'(CoefMax)) p_d = CoefMax;
    if (rounded < (TOTAL_W - 1)'(CoefMin)) p_d = CoefMin;
  end

  always_ff @(posedge clk_i) begin
    p_o <= p_d;
  end

endmodule
