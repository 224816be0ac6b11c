// Transform slice for layout: one class lane and the divider of its ratio
module ashl_xform_slice
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic signed [HORNER_S_W-1:0]                         s_i,
    input  logic        [           1:0][COEF_W-1:0]             top_i,
    input  logic        [ MAC_STEPS-1:0][       1:0][COEF_W-1:0] coef_i,
    output logic        [     OUT_W-1:0]                         ratio_o,
    output logic                                                 ratio_flag_o
);

  logic signed [COEF_W-1:0] num;
  logic signed [COEF_W-1:0] den;

  ashl_xform_lane u_lane (
      .clk_i (clk_i),
      .s_i   (s_i),
      .top_i (top_i),
      .coef_i(coef_i),
      .num_o (num),
      .den_o (den)
  );

  ashl_xform_div u_ratio (
      .clk_i(clk_i),
      .num_i(num),
      .den_i(den),
      .quotient_o(ratio_o),
      .flag_o(ratio_flag_o)
  );

endmodule
