// Flat-port shell around ashl_trk_sel for synthesis and lint
module ashl_trk_sel_syn
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    input logic fits_valid_i,
    input logic fits_sof_i,
    input logic fits_eof_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] fits_beat_i,
    input trk_ctx_t fits_ctx_i,
    input fit_t [NUM_FITTERS-1:0] fits_result_i,
    input trk_scalars_t [1:0] items_scalars_i,
    input trk_scalar_err_t [1:0] items_err_i,
    output logic tracks_valid_o,
    output trk_ctx_t tracks_ctx_o,
    output logic [TRACK_COUNT_W-1:0] tracks_count_o,
    output track_t [NUM_TRACKS-1:0] tracks_track_o
);

  ashl_trk_fit_if fit_bus ();
  ashl_trk_items_if items_bus ();
  ashl_trk_track_if track_bus ();

  assign fit_bus.valid = fits_valid_i;
  assign fit_bus.sof = fits_sof_i;
  assign fit_bus.eof = fits_eof_i;
  assign fit_bus.beat = fits_beat_i;
  assign fit_bus.ctx = fits_ctx_i;
  assign fit_bus.result = fits_result_i;

  assign items_bus.scalars = items_scalars_i;
  assign items_bus.err = items_err_i;

  assign tracks_valid_o = track_bus.valid;
  assign tracks_ctx_o = track_bus.ctx;
  assign tracks_count_o = track_bus.count;
  assign tracks_track_o = track_bus.track;

  ashl_trk_sel u_sel (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_ni),
      .fits     (fit_bus),
      .items    (items_bus),
      .tracks   (track_bus)
  );

endmodule
