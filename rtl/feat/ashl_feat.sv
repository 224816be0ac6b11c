// Feature former. Each of the 32 units computes one feature of each beat, one
// cycle apart, so we hold the sorted crossing for the second beat. The units
// decode their definitions a cycle ahead of each pick, with the bank taken from
// the last receiver word, and beat 1 carries the final flags of the crossing.
module ashl_feat
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_obj_if.snk obj,
    ashl_sorted_if.snk sorted,
    ashl_load_if.feat load,
    ashl_feat_if.src feat
);

  localparam int unsigned NumItems = 2 * NUM_FEATURES;

  // Definition words
  logic [1:0][NumItems-1:0][WORD_CW_W-1:0] def_cw;

  ashl_feat_items u_items (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load  (load),
      .cw_o  (def_cw)
  );

  // Crossing hold
  logic second_q;
  crossing_ctx_t hold_ctx_q;
  obj_t [NUM_TYPES-1:0][TOP_N-1:0] hold_top_q;
  logic [NUM_TYPES-1:0][SUM_W-1:0] hold_sum_q;
  logic [NUM_TYPES-1:0][COUNT_W-1:0] hold_count_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= sorted.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sorted.valid) begin
      hold_ctx_q   <= sorted.ctx;
      hold_top_q   <= sorted.top;
      hold_sum_q   <= sorted.sum;
      hold_count_q <= sorted.count;
    end
  end

  logic pick_en;
  crossing_ctx_t src_ctx;
  obj_t [NUM_TYPES-1:0][TOP_N-1:0] src_top;
  logic [NUM_TYPES-1:0][SUM_W-1:0] src_sum;
  logic [NUM_TYPES-1:0][COUNT_W-1:0] src_count;

  assign pick_en   = sorted.valid || second_q;
  assign src_ctx   = second_q ? hold_ctx_q : sorted.ctx;
  assign src_top   = second_q ? hold_top_q : sorted.top;
  assign src_sum   = second_q ? hold_sum_q : sorted.sum;
  assign src_count = second_q ? hold_count_q : sorted.count;

  // Bank look-ahead
  // We take the bank tag from the last receiver word, which comes LAT_SORT cycles
  // ahead of the sorted crossing and is early enough for the decode.
  logic [LAT_SORT-1:0] ahead_valid_q;
  logic [LAT_SORT-1:0] ahead_bank_q;
  logic def_en;
  logic def_beat;
  logic def_bank;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      ahead_valid_q <= '0;
    end else begin
      ahead_valid_q <= {ahead_valid_q[LAT_SORT-2:0], obj.valid && obj.eof};
    end
  end

  always_ff @(posedge clk_i) begin
    ahead_bank_q <= {ahead_bank_q[LAT_SORT-2:0], obj.ctx.bank};
  end

  // The select uses a local copy of the sorter valid to keep the port off the
  // timing path. Beat 1 is decoded in the cycle the sorter presents the crossing.
  assign def_beat = ahead_valid_q[LAT_SORT-1];
  assign def_en   = ahead_valid_q[LAT_SORT-2] || def_beat;
  assign def_bank = def_beat ? ahead_bank_q[LAT_SORT-1] : ahead_bank_q[LAT_SORT-2];

  // Stage control and context
  logic pick_valid_q;
  logic mult_valid_q;
  logic add_valid_q;
  logic pick_beat_q;
  logic mult_beat_q;
  logic add_beat_q;
  crossing_ctx_t pick_ctx_q;
  crossing_ctx_t mult_ctx_q;
  crossing_ctx_t add_ctx_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      pick_valid_q <= 1'b0;
      mult_valid_q <= 1'b0;
      add_valid_q  <= 1'b0;
      feat.valid   <= 1'b0;
    end else begin
      pick_valid_q <= pick_en;
      mult_valid_q <= pick_valid_q;
      add_valid_q  <= mult_valid_q;
      feat.valid   <= add_valid_q;
    end
  end

  // Feature units
  logic [FEAT_UNITS-1:0] unit_sbe;
  logic [FEAT_UNITS-1:0] unit_dbe;
  logic [FEAT_UNITS-1:0][FEAT_W-1:0] unit_feature;

  for (genvar u = 0; u < FEAT_UNITS; u++) begin : g_unit
    logic [1:0][FEAT_BEATS-1:0][WORD_CW_W-1:0] def_a;
    logic [1:0][FEAT_BEATS-1:0][WORD_CW_W-1:0] def_b;

    for (genvar k = 0; k < 2; k++) begin : g_bank
      for (genvar b = 0; b < FEAT_BEATS; b++) begin : g_beat
        assign def_a[k][b] = def_cw[k][2*(b*FEAT_UNITS+u)];
        assign def_b[k][b] = def_cw[k][2*(b*FEAT_UNITS+u)+1];
      end
    end

    ashl_feat_unit u_unit (
        .clk_i     (clk_i),
        .def_en_i  (def_en),
        .def_beat_i(def_beat),
        .def_bank_i(def_bank),
        .stage_en_i({add_valid_q, mult_valid_q, pick_valid_q, pick_en}),
        .top_i     (src_top),
        .sum_i     (src_sum),
        .count_i   (src_count),
        .def_a_i   (def_a),
        .def_b_i   (def_b),
        .sbe_o     (unit_sbe[u]),
        .dbe_o     (unit_dbe[u]),
        .feature_o (unit_feature[u])
    );
  end

  // Model errors of both beats
  logic mult_sbe_q;
  logic mult_dbe_q;
  logic first_sbe_q;
  logic first_dbe_q;

  always_ff @(posedge clk_i) begin
    if (pick_en) begin
      pick_ctx_q  <= src_ctx;
      pick_beat_q <= second_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid_q) begin
      mult_ctx_q  <= pick_ctx_q;
      mult_beat_q <= pick_beat_q;
      mult_sbe_q  <= |unit_sbe;
      mult_dbe_q  <= |unit_dbe;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mult_valid_q) begin
      add_beat_q <= mult_beat_q;
      add_ctx_q <= mult_ctx_q;
      add_ctx_q.flags[FLAG_MODEL] <= mult_ctx_q.flags[FLAG_MODEL] || mult_dbe_q
          || (mult_beat_q && first_dbe_q);
      add_ctx_q.sbe <= mult_ctx_q.sbe || mult_sbe_q || (mult_beat_q && first_sbe_q);
      if (!mult_beat_q) begin
        first_sbe_q <= mult_sbe_q;
        first_dbe_q <= mult_dbe_q;
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i) begin
    if (add_valid_q) begin
      feat.beat <= add_beat_q;
      feat.ctx  <= add_ctx_q;
    end
  end

  assign feat.feature = unit_feature;

endmodule
