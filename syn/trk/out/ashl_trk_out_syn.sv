// Flat-port shell around ashl_trk_out for synthesis
module ashl_trk_out_syn
  import ashl_trk_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           dp_rst_ni,
    input  logic                                           seq_t0_i,
    input  logic            [         ashl_pkg::XID_W-1:0] seq_xid_i,
    input  logic            [                   LAT_W-1:0] csr_latency_i,
    input  logic            [        ashl_pkg::FLAG_W-1:0] csr_error_mask_i,
    input  trk_scalars_t    [                         1:0] items_scalars_i,
    input  trk_scalar_err_t [                         1:0] items_err_i,
    input  logic                                           tracks_valid_i,
    input  trk_ctx_t                                       tracks_ctx_i,
    input  logic            [           TRACK_COUNT_W-1:0] tracks_count_i,
    input  track_t          [              NUM_TRACKS-1:0] tracks_track_i,
    output logic                                           release_valid_o,
    output trk_ctx_t                                       release_ctx_o,
    output logic            [           TRACK_COUNT_W-1:0] release_tracks_o,
    output logic            [NUM_OUT_LANES*OUT_LANE_W-1:0] trk_data_o,
    output logic            [           NUM_OUT_LANES-1:0] trk_valid_o,
    output logic            [           NUM_OUT_LANES-1:0] trk_sof_o
);

  ashl_seq_if seq_bus ();
  ashl_trk_csr_if csr_bus ();
  ashl_trk_items_if item_bus ();
  ashl_trk_track_if track_bus ();
  ashl_trk_release_if release_bus ();

  assign seq_bus.t0 = seq_t0_i;
  assign seq_bus.xid = seq_xid_i;

  assign csr_bus.latency = csr_latency_i;
  assign csr_bus.error_mask = csr_error_mask_i;

  assign item_bus.scalars = items_scalars_i;
  assign item_bus.err = items_err_i;

  assign track_bus.valid = tracks_valid_i;
  assign track_bus.ctx = tracks_ctx_i;
  assign track_bus.count = tracks_count_i;
  assign track_bus.track = tracks_track_i;

  assign release_valid_o = release_bus.valid;
  assign release_ctx_o = release_bus.ctx;
  assign release_tracks_o = release_bus.tracks;

  ashl_trk_out u_out (
      .clk_i      (clk_i),
      .dp_rst_ni  (dp_rst_ni),
      .seq        (seq_bus),
      .csr        (csr_bus),
      .items      (item_bus),
      .tracks     (track_bus),
      .frames     (release_bus),
      .trk_data_o (trk_data_o),
      .trk_valid_o(trk_valid_o),
      .trk_sof_o  (trk_sof_o)
  );

endmodule
