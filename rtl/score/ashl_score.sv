// Score accumulator. Each class score is the exact sum of the engine sums and
// the class base score, reduced in a carry-save tree, resolved by one
// carry-propagate add and saturated once. The cascade build also sends the
// exact sums to the partner and puts the partner add in place of our
// saturation stage.
module ashl_score
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic seq_locked_i,
    input logic marker_i,
    input logic [XID_W-1:0] marker_xid_i,
    input logic casc_ignore_i,
    input logic [3:0] casc_wait_i,
    input logic casc_in_valid_i,
    input logic [CASC_W-1:0] casc_in_data_i,
    output logic casc_out_valid_o,
    output logic [CASC_W-1:0] casc_out_data_o,
    ashl_engine_sum_if.snk engine_sums,
    ashl_load_if.score load,
    ashl_score_if.src score
);

  localparam int unsigned NumItems = NUM_CLASSES + 1;
  localparam int unsigned GenItem = NUM_CLASSES;
  localparam logic signed [XSUM_W-1:0] ScoreMax = XSUM_W'((1 << (SCORE_W - 1)) - 1);
  localparam logic signed [XSUM_W-1:0] ScoreMin = -XSUM_W'(1 << (SCORE_W - 1));

  // Banked items
  logic [1:0][NumItems-1:0][WORD_CW_W-1:0] item_cw;

  ashl_score_items #(
      .NUM_ITEMS(NumItems)
  ) u_items (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load     (load),
      .item_cw_o(item_cw)
  );

  // Item decode
  logic [NumItems-1:0][ITEM_W-1:0] item_data;
  logic [NumItems-1:0]             item_sbe;
  logic [NumItems-1:0]             item_dbe;

  for (genvar i = 0; i < NumItems; i++) begin : g_item
    ashl_secded_dec #(
        .DATA_W(ITEM_W)
    ) u_dec (
        .data_i (item_cw[engine_sums.ctx.bank][i][ITEM_W-1:0]),
        .check_i(item_cw[engine_sums.ctx.bank][i][WORD_CW_W-1:ITEM_W]),
        .data_o (item_data[i]),
        .sbe_o  (item_sbe[i]),
        .dbe_o  (item_dbe[i])
    );
  end

  // Carry-save trees
  logic [NUM_CLASSES-1:0][XSUM_W-1:0] tree_sum;
  logic [NUM_CLASSES-1:0][XSUM_W-1:0] tree_carry;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_tree
    logic [NUM_ENGINES-1:0][XSUM_W-1:0] term;

    for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_term
      assign term[e] = XSUM_W'($signed(engine_sums.class_sum[e][c]));
    end

    ashl_score_csa #(
        .TERMS(NUM_ENGINES),
        .WIDTH(XSUM_W)
    ) u_csa (
        .term_i (term),
        .sum_o  (tree_sum[c]),
        .carry_o(tree_carry[c])
    );
  end

  // Stage 1
  logic                                        s1_valid;
  crossing_ctx_t                               s1_ctx;
  logic          [      GEN_W-1:0]             s1_gen;
  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] s1_sum;
  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] s1_carry;
  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] s1_base;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= engine_sums.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_ctx <= engine_sums.ctx;
    s1_ctx.flags[FLAG_MODEL] <= engine_sums.ctx.flags[FLAG_MODEL] || (|item_dbe);
    s1_ctx.sbe <= engine_sums.ctx.sbe || (|item_sbe);
    s1_gen <= item_data[GenItem][GEN_W-1:0];
    s1_sum <= tree_sum;
    s1_carry <= tree_carry;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      s1_base[c] <= XSUM_W'($signed(item_data[c][SCORE_W-1:0]));
    end
  end

  // Stage 2
  logic                                        s2_valid;
  crossing_ctx_t                               s2_ctx;
  logic          [      GEN_W-1:0]             s2_gen;
  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] s2_xsum;
  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] base_sum;
  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] base_carry;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_base
    ashl_score_csa #(
        .TERMS(3),
        .WIDTH(XSUM_W)
    ) u_csa (
        .term_i ({s1_base[c], s1_carry[c], s1_sum[c]}),
        .sum_o  (base_sum[c]),
        .carry_o(base_carry[c])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_ctx <= s1_ctx;
    s2_gen <= s1_gen;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      s2_xsum[c] <= base_sum[c] + base_carry[c];
    end
  end

  if (CASCADE) begin : g_cascade
    ashl_score_casc u_casc (
        .clk_i           (clk_i),
        .dp_rst_ni       (dp_rst_ni),
        .seq_locked_i    (seq_locked_i),
        .marker_i        (marker_i),
        .marker_xid_i    (marker_xid_i),
        .ignore_i        (casc_ignore_i),
        .wait_i          (casc_wait_i),
        .esum_valid_i    (engine_sums.valid),
        .esum_ctx_i      (engine_sums.ctx),
        .base_dbe_i      (|item_dbe[NUM_CLASSES-1:0]),
        .gen_i           (item_data[GenItem][GEN_W-1:0]),
        .own_valid_i     (s2_valid),
        .own_ctx_i       (s2_ctx),
        .own_gen_i       (s2_gen),
        .own_xsum_i      (s2_xsum),
        .casc_in_valid_i (casc_in_valid_i),
        .casc_in_data_i  (casc_in_data_i),
        .casc_out_valid_o(casc_out_valid_o),
        .casc_out_data_o (casc_out_data_o),
        .score           (score)
    );
  end else begin : g_standalone
    // Stage 3, saturation
    always_ff @(posedge clk_i) begin
      if (!dp_rst_ni) begin
        score.valid <= 1'b0;
      end else begin
        score.valid <= s2_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      score.ctx <= s2_ctx;
      score.gen <= s2_gen;
      score.exact_sum <= s2_xsum;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if ($signed(s2_xsum[c]) > ScoreMax) begin
          score.score[c] <= SCORE_W'(ScoreMax);
        end else if ($signed(s2_xsum[c]) < ScoreMin) begin
          score.score[c] <= SCORE_W'(ScoreMin);
        end else begin
          score.score[c] <= s2_xsum[c][SCORE_W-1:0];
        end
      end
    end

    assign casc_out_valid_o = 1'b0;
    assign casc_out_data_o  = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    // Partner ports and cascade settings
    logic unused_casc;
    assign unused_casc = ^{seq_locked_i, marker_i, marker_xid_i, casc_ignore_i, casc_wait_i,
                           casc_in_valid_i, casc_in_data_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Unused base item bits
  logic unused_bits;
  always_comb begin
    unused_bits = 1'b0;
    for (int unsigned i = 0; i < NumItems; i++) begin
      unused_bits ^= ^item_data[i][ITEM_W-1:SCORE_W];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
