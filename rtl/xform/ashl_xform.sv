// Output transform. It evaluates a Pade logistic per class, or a Pade exp
// with normalization for softmax, in a fixed pipeline. Each class lane runs a
// numerator and a denominator Horner chain into a divider, and a second
// divider normalizes by the sum of the exps, or by 2**16 in logistic mode, so
// both modes take the same path.
module ashl_xform
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 dp_rst_ni,
          ashl_score_if.snk     score,
          ashl_load_if.xform    load,
          ashl_xform_out_if.src xform_out
);

  localparam logic signed [HORNER_S_W-1:0] SMax = {1'b0, {(HORNER_S_W - 1) {1'b1}}};
  localparam logic signed [HORNER_S_W-1:0] SMin = {1'b1, {(HORNER_S_W - 1) {1'b0}}};
  localparam int unsigned S_SHIFT = 4;
  localparam int unsigned S_KEEP = HORNER_S_W - S_SHIFT;
  localparam logic [DIV_W-1:0] UnitDen = DIV_W'(1) << OUT_W;

  xform_model_t [1:0] model;
  // Coefficients are picked per stage and never from the entry bank.
  /* verilator lint_off UNUSEDSIGNAL */
  xform_model_t entry;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ST_NORM:1] valid_q;
  xform_ctrl_t [ST_NORM:1] ctrl_q;
  xform_ctrl_t ctrl_in;
  xform_ctrl_t ctrl_sum;

  logic [CROSSING_SLOT_W-1:0] slot_q;
  xform_side_t side_q[CROSSING_SLOTS];
  xform_side_t side_in;
  xform_side_t side_out;

  logic [NUM_CLASSES-1:0][MAGNITUDE_W-1:0] magnitude_d;
  logic [NUM_CLASSES-1:0][OFFSET_W-1:0] offset_d;
  logic [NUM_CLASSES-1:0][MAGNITUDE_W-1:0] magnitude_q;
  logic [NUM_CLASSES-1:0][OFFSET_W-1:0] offset_q;
  logic [SHAPE_W-1:0] range_q;
  logic signed [SHAPE_W-1:0] centre_q;
  logic signed [OFFSET_W-1:0] range_offset_q;

  logic signed [OFFSET_W-1:0] offset[NUM_CLASSES];
  logic [NUM_CLASSES-1:0][HORNER_S_W-1:0] s_d;
  logic [NUM_CLASSES-1:0][HORNER_S_W-1:0] s_q;
  logic [1:0][COEF_W-1:0] top_q;
  logic [MAC_STEPS-1:0][1:0][COEF_W-1:0] coef_q;

  logic [NUM_CLASSES-1:0][COEF_W-1:0] num;
  logic [NUM_CLASSES-1:0][COEF_W-1:0] den;
  logic [NUM_CLASSES-1:0][OUT_W-1:0] ratio;
  logic [NUM_CLASSES-1:0] ratio_flag;
  logic [EXP_SUM_W-1:0] exp_sum;
  logic [NUM_CLASSES-1:0][DIV_W-1:0] norm_num_d;
  logic [NUM_CLASSES-1:0][DIV_W-1:0] norm_num_q;
  logic [DIV_W-1:0] norm_den_q;
  logic [NUM_CLASSES-1:0][OUT_W-1:0] norm;
  logic [NUM_CLASSES-1:0] norm_flag;

  logic out_valid_q;
  crossing_ctx_t out_ctx_q;
  logic [GEN_W-1:0] out_gen_q;
  logic [NUM_CLASSES-1:0][SCORE_W-1:0] out_score_q;
  logic [NUM_CLASSES-1:0][OUT_W-1:0] out_q;

  if (ST_OUT != LAT_XFORM) begin : g_budget
    $error("transform stages do not add up to LAT_XFORM");
  end

  // Banked items
  ashl_xform_items u_items (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load   (load),
      .model_o(model)
  );

  assign entry = model[score.ctx.bank];

  // Entry control and side buffer
  always_comb begin
    ctrl_in.bank    = score.ctx.bank;
    ctrl_in.softmax = entry.softmax;
    ctrl_in.active  = entry.active;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ctrl_in.negative[c] = score.score[c][SCORE_W-1];
    end
    ctrl_in.slot = slot_q;
    ctrl_in.xform = 1'b0;

    side_in.ctx = score.ctx;
    side_in.ctx.flags[FLAG_MODEL] = score.ctx.flags[FLAG_MODEL] | entry.dbe;
    side_in.ctx.sbe = score.ctx.sbe | entry.sbe;
    side_in.gen = score.gen;
    side_in.score = score.score;
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      slot_q <= '0;
    end else if (score.valid) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (score.valid) begin
      side_q[slot_q] <= side_in;
    end
  end

  // Stage valids and control
  always_comb begin
    ctrl_sum = ctrl_q[ST_RATIO];
    ctrl_sum.xform = ctrl_q[ST_RATIO].xform | (|(ratio_flag & ctrl_q[ST_RATIO].active));
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ST_NORM-1:1], score.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    ctrl_q[1] <= ctrl_in;
    for (int n = 2; n <= ST_NORM; n++) begin
      ctrl_q[n] <= (n == ST_SUM) ? ctrl_sum : ctrl_q[n-1];
    end
  end

  // Class magnitudes
  always_comb begin
    logic signed [MAGNITUDE_W-1:0] diff[NUM_CLASSES][NUM_CLASSES];
    logic [NUM_CLASSES-1:0] winner;

    for (int i = 0; i < NUM_CLASSES; i++) begin
      for (int j = 0; j < NUM_CLASSES; j++) begin
        diff[i][j] = MAGNITUDE_W'($signed(score.score[i])) - MAGNITUDE_W'($signed(score.score[j]));
      end
    end

    // Lowest class wins a tie
    for (int i = 0; i < NUM_CLASSES; i++) begin
      winner[i] = entry.active[i];
      for (int j = 0; j < NUM_CLASSES; j++) begin
        if (j < i && entry.active[j] && diff[i][j] <= 0) winner[i] = 1'b0;
        if (j > i && entry.active[j] && diff[i][j] < 0) winner[i] = 1'b0;
      end
    end

    // Softmax keeps m - score for the clamp and score - m as the signed offset.
    for (int c = 0; c < NUM_CLASSES; c++) begin
      magnitude_d[c] = '0;
      offset_d[c] = '0;
      if (entry.active[c] && entry.softmax) begin
        for (int i = 0; i < NUM_CLASSES; i++) begin
          if (winner[i]) begin
            magnitude_d[c] = diff[i][c];
            offset_d[c] = OFFSET_W'(diff[c][i]);
          end
        end
      end else if (entry.active[c]) begin
        if (score.score[c][SCORE_W-1]) begin
          magnitude_d[c] = -MAGNITUDE_W'($signed(score.score[c]));
        end else begin
          magnitude_d[c] = MAGNITUDE_W'(score.score[c]);
        end
        offset_d[c] = OFFSET_W'(magnitude_d[c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    magnitude_q <= magnitude_d;
    offset_q <= offset_d;
    range_q <= entry.range;
    centre_q <= entry.centre;
    if (entry.softmax) begin
      range_offset_q <= -OFFSET_W'(entry.range) - OFFSET_W'(entry.centre);
    end else begin
      range_offset_q <= OFFSET_W'(entry.range) - OFFSET_W'(entry.centre);
    end
  end

  // Clamp, centre, scale and saturate
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (magnitude_q[c] > MAGNITUDE_W'(range_q)) begin
        offset[c] = range_offset_q;
      end else begin
        offset[c] = $signed(offset_q[c]) - OFFSET_W'(centre_q);
      end

      if (offset[c][OFFSET_W-1:S_KEEP-1] != '0 && offset[c][OFFSET_W-1:S_KEEP-1] != '1) begin
        s_d[c] = offset[c][OFFSET_W-1] ? SMin : SMax;
      end else begin
        s_d[c] = {offset[c][S_KEEP-1:0], S_SHIFT'(0)};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s_q <= s_d;
  end

  // Coefficients per stage
  // Every stage picks its coefficients by the bank of the crossing it holds,
  // because crossings of both banks can be in the chains at once.
  always_ff @(posedge clk_i) begin
    top_q[0] <= model[ctrl_q[ST_MAG].bank].num[PADE_TERMS-1];
    top_q[1] <= model[ctrl_q[ST_MAG].bank].den[PADE_TERMS-1];
    for (int j = 0; j < MAC_STEPS; j++) begin
      coef_q[j][0] <= model[ctrl_q[ST_S+2*j].bank].num[MAC_STEPS-1-j];
      coef_q[j][1] <= model[ctrl_q[ST_S+2*j].bank].den[MAC_STEPS-1-j];
    end
  end

  // Class lanes
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_lane
    ashl_xform_lane u_lane (
        .clk_i (clk_i),
        .s_i   (s_q[c]),
        .top_i (top_q),
        .coef_i(coef_q),
        .num_o (num[c]),
        .den_o (den[c])
    );

    ashl_xform_div u_ratio (
        .clk_i(clk_i),
        .num_i(num[c]),
        .den_i(den[c]),
        .quotient_o(ratio[c]),
        .flag_o(ratio_flag[c])
    );

    ashl_xform_div u_norm (
        .clk_i(clk_i),
        .num_i(norm_num_q[c]),
        .den_i(norm_den_q),
        .quotient_o(norm[c]),
        .flag_o(norm_flag[c])
    );
  end

  // Exp sum or logistic symmetry
  always_comb begin
    exp_sum = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (ctrl_q[ST_RATIO].active[c]) exp_sum = exp_sum + EXP_SUM_W'(ratio[c]);
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!ctrl_q[ST_RATIO].softmax && ctrl_q[ST_RATIO].negative[c]) begin
        norm_num_d[c] = {(DIV_W - OUT_W)'(0), ~ratio[c]};
      end else begin
        norm_num_d[c] = {(DIV_W - OUT_W)'(0), ratio[c]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    norm_num_q <= norm_num_d;
    norm_den_q <= ctrl_q[ST_RATIO].softmax ? DIV_W'(exp_sum) : UnitDen;
  end

  // Output register
  assign side_out = side_q[ctrl_q[ST_NORM].slot];

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[ST_NORM];
    end
  end

  always_ff @(posedge clk_i) begin
    out_ctx_q <= side_out.ctx;
    out_ctx_q.flags[FLAG_XFORM] <= side_out.ctx.flags[FLAG_XFORM] | ctrl_q[ST_NORM].xform
        | (|(norm_flag & ctrl_q[ST_NORM].active));
    out_gen_q <= side_out.gen;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      out_score_q[c] <= ctrl_q[ST_NORM].active[c] ? side_out.score[c] : '0;
      out_q[c] <= ctrl_q[ST_NORM].active[c] ? norm[c] : '0;
    end
  end

  assign xform_out.valid = out_valid_q;
  assign xform_out.ctx   = out_ctx_q;
  assign xform_out.gen   = out_gen_q;
  assign xform_out.score = out_score_q;
  assign xform_out.out   = out_q;

endmodule
