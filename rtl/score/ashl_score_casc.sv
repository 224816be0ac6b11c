// Cascade part of the score accumulator, with the partial-score output and the
// partner add. Our exact sums wait until the deadline of their crossing, when the
// alignment buffer hands over the partner word. We check the word and add the
// two sums exactly in one cycle, and saturate once in the next.
module ashl_score_casc
  import ashl_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           dp_rst_ni,
    input  logic                                           seq_locked_i,
    input  logic                                           marker_i,
    input  logic             [      XID_W-1:0]             marker_xid_i,
    input  logic                                           ignore_i,
    input  logic             [            3:0]             wait_i,
    input  logic                                           esum_valid_i,
    input  crossing_ctx_t                                  esum_ctx_i,
    input  logic                                           base_dbe_i,
    input  logic             [      GEN_W-1:0]             gen_i,
    input  logic                                           own_valid_i,
    input  crossing_ctx_t                                  own_ctx_i,
    input  logic             [      GEN_W-1:0]             own_gen_i,
    input  logic             [NUM_CLASSES-1:0][XSUM_W-1:0] own_xsum_i,
    input  logic                                           casc_in_valid_i,
    input  logic             [     CASC_W-1:0]             casc_in_data_i,
    output logic                                           casc_out_valid_o,
    output logic             [     CASC_W-1:0]             casc_out_data_o,
           ashl_score_if.src                               score
);

  localparam int unsigned TotalW = XSUM_W + 1;
  localparam logic signed [TotalW-1:0] ScoreMax = TotalW'((1 << (SCORE_W - 1)) - 1);
  localparam logic signed [TotalW-1:0] ScoreMin = -TotalW'(1 << (SCORE_W - 1));
  localparam logic signed [TotalW-1:0] XsumMax = TotalW'((1 << (XSUM_W - 1)) - 1);
  localparam logic signed [TotalW-1:0] XsumMin = -TotalW'(1 << (XSUM_W - 1));

  typedef struct packed {
    crossing_ctx_t                      ctx;
    logic [GEN_W-1:0]                   gen;
    logic [NUM_CLASSES-1:0][XSUM_W-1:0] exact_sum;
  } own_t;

  // Partial scores to the partner
  ashl_score_part u_part (
      .clk_i           (clk_i),
      .dp_rst_ni       (dp_rst_ni),
      .esum_valid_i    (esum_valid_i),
      .esum_ctx_i      (esum_ctx_i),
      .base_dbe_i      (base_dbe_i),
      .gen_i           (gen_i),
      .xsum_i          (own_xsum_i),
      .casc_out_valid_o(casc_out_valid_o),
      .casc_out_data_o (casc_out_data_o)
  );

  // Waiting exact sums
  // At most two crossings wait between T0 + 37 and T0 + 40 + W.
  own_t own_q[2];

  always_ff @(posedge clk_i) begin
    if (own_valid_i) begin
      own_q[own_ctx_i.xid[0]] <= '{ctx: own_ctx_i, gen: own_gen_i, exact_sum: own_xsum_i};
    end
  end

  // Partner words
  logic                   take_valid;
  logic       [XID_W-1:0] take_xid;
  logic                   take_present;
  casc_word_t             take_word;

  ashl_score_align u_align (
      .clk_i          (clk_i),
      .dp_rst_ni      (dp_rst_ni),
      .seq_locked_i   (seq_locked_i),
      .marker_i       (marker_i),
      .marker_xid_i   (marker_xid_i),
      .wait_i         (wait_i),
      .crossing_i     (own_valid_i),
      .casc_in_valid_i(casc_in_valid_i),
      .casc_in_data_i (casc_in_data_i),
      .take_valid_o   (take_valid),
      .take_xid_o     (take_xid),
      .take_present_o (take_present),
      .take_word_o    (take_word)
  );

  // Check and exact add
  own_t                                        own;
  logic                                        use_partner;
  logic                                        casc_error;
  logic          [     FLAG_W-1:0]             partner_flags;
  logic                                        c1_valid;
  crossing_ctx_t                               c1_ctx;
  logic          [      GEN_W-1:0]             c1_gen;
  logic          [NUM_CLASSES-1:0][TotalW-1:0] c1_total;

  assign own = own_q[take_xid[0]];
  assign use_partner = take_present && !ignore_i;
  assign casc_error = !ignore_i
      && (!take_present || take_word.gen != own.gen || (take_word.flags & CASC_SENT_FLAGS) != '0);
  assign partner_flags = use_partner ? take_word.flags & CASC_SENT_FLAGS : '0;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= take_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_ctx <= own.ctx;
    c1_ctx.flags <= own.ctx.flags | partner_flags | FLAG_W'(casc_error) << FLAG_CASCADE;
    c1_gen <= own.gen;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      c1_total[c] <= TotalW'($signed(own.exact_sum[c])) +
          (use_partner ? TotalW'($signed(take_word.exact_sum[c])) : '0);
    end
  end

  // Final saturation
  // We clamp the exact sum on the score bus to its width too. Only a malformed
  // partner word can reach that limit, and the saturated score is the same either
  // way.
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      score.valid <= 1'b0;
    end else begin
      score.valid <= c1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    score.ctx <= c1_ctx;
    score.gen <= c1_gen;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if ($signed(c1_total[c]) > ScoreMax) begin
        score.score[c] <= SCORE_W'(ScoreMax);
      end else if ($signed(c1_total[c]) < ScoreMin) begin
        score.score[c] <= SCORE_W'(ScoreMin);
      end else begin
        score.score[c] <= c1_total[c][SCORE_W-1:0];
      end
      if ($signed(c1_total[c]) > XsumMax) begin
        score.exact_sum[c] <= XSUM_W'(XsumMax);
      end else if ($signed(c1_total[c]) < XsumMin) begin
        score.exact_sum[c] <= XSUM_W'(XsumMin);
      end else begin
        score.exact_sum[c] <= c1_total[c][XSUM_W-1:0];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Crossing IDs for the checker
  logic unused_xid;
  assign unused_xid = ^{take_xid[XID_W-1:1], take_word.xid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
