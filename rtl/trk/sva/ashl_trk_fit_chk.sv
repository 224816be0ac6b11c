// Assertions for the track fitter
module ashl_trk_fit_chk
  import ashl_trk_pkg::*;
#(
    parameter int unsigned FIT_LATENCY = 11
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                dp_rst_ni,
    input logic                                slots_valid,
    input logic                                feeding_q,
    input logic                                feed_valid,
    input slot_t    [         NUM_FITTERS-1:0] feed_slot,
    input logic                                load_rd_valid,
    input logic     [         LOAD_DATA_W-1:0] load_rdata,
    input logic     [        LOAD_CHECK_W-1:0] load_rcheck,
    input logic                                fits_valid,
    input logic                                fits_sof,
    input logic                                fits_eof,
    input logic     [ashl_pkg::WORD_IDX_W-1:0] fits_beat,
    input trk_ctx_t                            fits_ctx,
    input fit_t     [         NUM_FITTERS-1:0] fits_result
);

  localparam int unsigned BeatW = ashl_pkg::WORD_IDX_W;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(FIT_BEATS - 1);

  // Crossings one slot apart
  a_strobe_idle :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slots_valid |-> !feeding_q);

  // Feed to result history
  logic [FIT_LATENCY-1:0]                  strobe_history;
  logic [FIT_LATENCY-1:0]                  feed_history;
  logic [FIT_LATENCY-1:0][NUM_FITTERS-1:0] slot_valid_history;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      strobe_history <= '0;
      feed_history   <= '0;
    end else begin
      strobe_history <= {strobe_history[FIT_LATENCY-2:0], slots_valid};
      feed_history   <= {feed_history[FIT_LATENCY-2:0], feed_valid};
    end
    slot_valid_history <= {
      slot_valid_history[FIT_LATENCY-2:0], {feed_slot[1].valid, feed_slot[0].valid}
    };
  end

  a_sof_at_latency :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_sof == strobe_history[FIT_LATENCY-1]);

  a_beat_at_latency :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_valid == feed_history[FIT_LATENCY-1]);

  for (genvar r = 0; r < NUM_FITTERS; r++) begin : g_result
    a_result_of_valid_slot :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        fits_valid |-> fits_result[r].valid == slot_valid_history[FIT_LATENCY-1][r]);

    a_result_in_beat :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni) fits_result[r].valid |-> fits_valid);

    a_dbe_valid :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        fits_result[r].valid && fits_result[r].dbe |-> fits_ctx.flags[FLAG_ECC]);
  end

  // Eleven beats in order
  a_sof_beat :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_sof |-> fits_valid && (fits_beat == '0));

  a_eof_beat :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_eof |-> fits_valid && (fits_beat == LastBeat));

  a_beat_next :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_valid && !fits_eof |=> fits_valid && !fits_sof && (fits_beat == $past(
      fits_beat
  ) + 1'b1));

  // Only the error marks of the context change within a crossing
  trk_ctx_t fixed_ctx;

  always_comb begin
    fixed_ctx = fits_ctx;
    fixed_ctx.sbe = 1'b0;
    fixed_ctx.flags[FLAG_ECC] = 1'b0;
  end

  a_context_held :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_valid && !fits_eof |=> fixed_ctx == $past(
      fixed_ctx
  ));

  a_errors_kept :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_valid && !fits_eof |=> (fits_ctx.sbe || !$past(
      fits_ctx.sbe
  )) && (fits_ctx.flags[FLAG_ECC] || !$past(
      fits_ctx.flags[FLAG_ECC]
  )));

  // Read-back only in its cycle
  logic [LOAD_RD_LAT-1:0] read_history;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_history <= '0;
    end else begin
      read_history <= {read_history[LOAD_RD_LAT-2:0], load_rd_valid};
    end
  end

  a_rdata_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !read_history[LOAD_RD_LAT-1] |-> (load_rdata == '0) && (load_rcheck == '0));

endmodule

bind ashl_trk_fit ashl_trk_fit_chk #(
    .FIT_LATENCY(FitLatency)
) u_fit_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dp_rst_ni    (dp_rst_ni),
    .slots_valid  (slots.valid),
    .feeding_q    (feeding_q),
    .feed_valid   (feed_valid),
    .feed_slot    (feed_slot),
    .load_rd_valid(load.request.rd_valid),
    .load_rdata   (load.rdata_fit),
    .load_rcheck  (load.rcheck_fit),
    .fits_valid   (fits.valid),
    .fits_sof     (fits.sof),
    .fits_eof     (fits.eof),
    .fits_beat    (fits.beat),
    .fits_ctx     (fits.ctx),
    .fits_result  (fits.result)
);
