// Assertions for the score accumulator
module ashl_score_chk
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         dp_rst_ni,
    input logic          [            3:0]              wait_i,
    input logic                                         esum_valid_i,
    input crossing_ctx_t                                esum_ctx_i,
    input logic                                         score_valid_i,
    input crossing_ctx_t                                score_ctx_i,
    input logic          [NUM_CLASSES-1:0][SCORE_W-1:0] score_i,
    input logic          [NUM_CLASSES-1:0][ XSUM_W-1:0] xsum_i,
    input logic                                         rd_valid_i,
    input logic          [     PAIR_W-1:0]              rdata_i,
    input logic          [    CHECK_W-1:0]              rcheck_i
);

  localparam logic [FLAG_W-1:0] KeptFlags = ~FLAG_W'(1 << FLAG_MODEL);

  function automatic logic [SCORE_W-1:0] saturate(logic [XSUM_W-1:0] sum);
    if ($signed(sum) > $signed(XSUM_W'(32767))) return SCORE_W'(32767);
    if ($signed(sum) < -$signed(XSUM_W'(32768))) return SCORE_W'(-32768);
    return sum[SCORE_W-1:0];
  endfunction

  if (!CASCADE) begin : g_standalone
    // Fixed latency and context
    a_latency_fixed :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        esum_valid_i |-> ##LAT_SCORE score_valid_i);

    a_no_extra_score :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni) score_valid_i |-> $past(
        esum_valid_i, LAT_SCORE
    ));

    a_ctx_kept :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        score_valid_i |-> score_ctx_i.xid == $past(
        esum_ctx_i.xid, LAT_SCORE
    ) && score_ctx_i.bank == $past(
        esum_ctx_i.bank, LAT_SCORE
    ) && (score_ctx_i.flags & KeptFlags) == ($past(
        esum_ctx_i.flags, LAT_SCORE
    ) & KeptFlags));

    a_flags_only_grow :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni) score_valid_i && $past(
        esum_ctx_i.flags[FLAG_MODEL], LAT_SCORE
    ) |-> score_ctx_i.flags[FLAG_MODEL]);

    a_sbe_only_grows :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni) score_valid_i && $past(
        esum_ctx_i.sbe, LAT_SCORE
    ) |-> score_ctx_i.sbe);

    /* verilator lint_off UNUSEDSIGNAL */
    // Wait point, cascade build only
    logic unused_wait;
    assign unused_wait = ^wait_i;
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_cascade
    // The partner add takes the place of the standalone stage and leaves the scores
    // 4 + W cycles later. Flags can only be added to those of the crossing.
    localparam int unsigned HistoryLength = LAT_SCORE + 4 + CASC_WAIT_MAX;

    logic          [HistoryLength-1:0] valid_history;
    crossing_ctx_t                     ctx_history   [HistoryLength];
    logic          [              4:0] back;

    assign back = 5'(LAT_SCORE + 3) + 5'(wait_i);

    always_ff @(posedge clk_i) begin
      if (!dp_rst_ni) begin
        valid_history <= '0;
      end else begin
        valid_history <= {valid_history[HistoryLength-2:0], esum_valid_i};
      end
      ctx_history[0] <= esum_ctx_i;
      for (int unsigned i = 1; i < HistoryLength; i++) begin
        ctx_history[i] <= ctx_history[i-1];
      end
    end

    a_latency_fixed :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        score_valid_i == valid_history[back]);

    a_ctx_kept :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        score_valid_i |-> score_ctx_i.xid == ctx_history[back].xid
        && score_ctx_i.bank == ctx_history[back].bank
        && (score_ctx_i.flags & ctx_history[back].flags) == ctx_history[back].flags);

    a_sbe_only_grows :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        score_valid_i && ctx_history[back].sbe |-> score_ctx_i.sbe);
  end

  // Exact sum saturation
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    a_saturated_once :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        score_valid_i |-> score_i[c] == saturate(
        xsum_i[c]
    ));
  end

  // Read-back timing
  a_readback_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rdata_i != '0 || rcheck_i != '0) |-> $past(
      rd_valid_i, LOAD_RD_LAT
  ));

endmodule

bind ashl_score ashl_score_chk #(
    .CASCADE(CASCADE)
) u_score_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dp_rst_ni    (dp_rst_ni),
    .wait_i       (casc_wait_i),
    .esum_valid_i (engine_sums.valid),
    .esum_ctx_i   (engine_sums.ctx),
    .score_valid_i(score.valid),
    .score_ctx_i  (score.ctx),
    .score_i      (score.score),
    .xsum_i       (score.exact_sum),
    .rd_valid_i   (load.request.rd_valid),
    .rdata_i      (load.rdata_score),
    .rcheck_i     (load.rcheck_score)
);
