// Assertions of the track selector, bound into every ashl_trk_sel
module ashl_trk_sel_chk
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    input logic fits_valid_i,
    input logic fits_sof_i,
    input logic fits_eof_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] fits_beat_i,
    input logic fits_bank_i,
    input logic tracks_valid_i,
    input logic [NUM_TRUNC-1:0] tracks_trunc_i,
    input logic tracks_trunc_flag_i,
    input logic [TRACK_COUNT_W-1:0] tracks_count_i,
    input track_t [NUM_TRACKS-1:0] tracks_track_i
);

  localparam int unsigned MagnitudeW = PARAM_W + 1;

  function automatic logic [MagnitudeW-1:0] magnitude(logic signed [PARAM_W-1:0] curv);
    logic signed [MagnitudeW-1:0] wide;
    wide = MagnitudeW'(curv);
    return wide < 0 ? -wide : wide;
  endfunction

  // Placed tracks first in pT order, the rest all zero
  function automatic logic tracks_ordered(track_t [NUM_TRACKS-1:0] track,
                                          logic [TRACK_COUNT_W-1:0] count);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned j = 0; j < NUM_TRACKS; j++) begin
      if (track[j].valid != (j < count)) ordered = 1'b0;
      if (!track[j].valid && track[j] != '0) ordered = 1'b0;
      if (j > 0 && track[j].valid) begin
        if (magnitude(track[j].curv) < magnitude(track[j-1].curv)) ordered = 1'b0;
      end
    end
    return ordered;
  endfunction

  // Datapath run history
  logic [LAT_SEL-1:0] run_q;
  logic ran_all;

  always_ff @(posedge clk_i) begin
    run_q <= {run_q[LAT_SEL-2:0], dp_rst_ni};
  end

  assign ran_all = &run_q;

  // Beat framing from the fitters
  ashl_trk_beat_chk #(
      .BEATS(FIT_BEATS)
  ) u_beat_chk (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_ni),
      .valid_i  (fits_valid_i),
      .sof_i    (fits_sof_i),
      .eof_i    (fits_eof_i),
      .beat_i   (fits_beat_i)
  );

  // The cut is read in the bank of each beat, so the bank holds over the crossing
  a_bank_stable :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      fits_valid_i && !fits_sof_i |-> fits_bank_i == $past(
      fits_bank_i
  ));

  // Output timing
  a_valid_after_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) $past(
      fits_valid_i && fits_eof_i, LAT_SEL
  ) && ran_all |-> tracks_valid_i);

  a_valid_has_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) tracks_valid_i |-> $past(
      fits_valid_i && fits_eof_i, LAT_SEL
  ));

  // Track slots and truncation
  a_tracks_ordered :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) tracks_valid_i |-> tracks_ordered(
      tracks_track_i, tracks_count_i
  ));

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      tracks_valid_i |-> tracks_count_i <= TRACK_COUNT_W'(NUM_TRACKS));

  a_tracks_full :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      tracks_valid_i && tracks_trunc_i[TRUNC_TRACKS] |->
      tracks_count_i == TRACK_COUNT_W'(NUM_TRACKS));

  a_trunc_flag :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      tracks_valid_i && tracks_trunc_i != '0 |-> tracks_trunc_flag_i);

endmodule

bind ashl_trk_sel ashl_trk_sel_chk u_sel_chk (
    .clk_i              (clk_i),
    .dp_rst_ni          (dp_rst_ni),
    .fits_valid_i       (fits.valid),
    .fits_sof_i         (fits.sof),
    .fits_eof_i         (fits.eof),
    .fits_beat_i        (fits.beat),
    .fits_bank_i        (fits.ctx.bank),
    .tracks_valid_i     (tracks.valid),
    .tracks_trunc_i     (tracks.ctx.trunc),
    .tracks_trunc_flag_i(tracks.ctx.flags[FLAG_TRUNC]),
    .tracks_count_i     (tracks.count),
    .tracks_track_i     (tracks.track)
);
