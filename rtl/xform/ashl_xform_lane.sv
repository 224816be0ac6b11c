// Numerator and denominator Horner chains of one class lane
module ashl_xform_lane
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic signed [HORNER_S_W-1:0]                         s_i,
    input  logic        [           1:0][COEF_W-1:0]             top_i,
    input  logic        [ MAC_STEPS-1:0][       1:0][COEF_W-1:0] coef_i,
    output logic signed [    COEF_W-1:0]                         num_o,
    output logic signed [    COEF_W-1:0]                         den_o
);

  localparam int unsigned S_DELAY = 2 * (MAC_STEPS - 1);

  logic signed [HORNER_S_W-1:0] s_q[S_DELAY];
  logic signed [HORNER_S_W-1:0] s_step[MAC_STEPS];
  logic signed [COEF_W-1:0] p_num[MAC_STEPS+1];
  logic signed [COEF_W-1:0] p_den[MAC_STEPS+1];

  // Input held two cycles
  always_ff @(posedge clk_i) begin
    s_q[0] <= s_i;
    for (int i = 1; i < S_DELAY; i++) begin
      s_q[i] <= s_q[i-1];
    end
  end

  assign s_step[0] = s_i;
  for (genvar j = 1; j < MAC_STEPS; j++) begin : g_tap
    assign s_step[j] = s_q[2*j-1];
  end

  assign p_num[0] = top_i[0];
  assign p_den[0] = top_i[1];

  // Chains, highest coefficient first
  for (genvar j = 0; j < MAC_STEPS; j++) begin : g_step
    ashl_xform_mac u_num (
        .clk_i (clk_i),
        .p_i   (p_num[j]),
        .s_i   (s_step[j]),
        .coef_i(coef_i[j][0]),
        .p_o   (p_num[j+1])
    );

    ashl_xform_mac u_den (
        .clk_i (clk_i),
        .p_i   (p_den[j]),
        .s_i   (s_step[j]),
        .coef_i(coef_i[j][1]),
        .p_o   (p_den[j+1])
    );
  end

  assign num_o = p_num[MAC_STEPS];
  assign den_o = p_den[MAC_STEPS];

endmodule
