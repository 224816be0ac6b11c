// Broadcast slice for layout: the entry register and the filter of one engine
module ashl_bcast_slice
  import ashl_pkg::*;
#(
    parameter int unsigned ENGINES = 1
) (
    input  logic                                                         clk_i,
    input  logic                                                         dp_rst_ni,
    input  logic                                                         feat_valid_i,
    input  logic                                                         feat_beat_i,
    input  crossing_ctx_t                                                feat_ctx_i,
    input  logic          [FEAT_UNITS-1:0][      FEAT_W-1:0]             feat_feature_i,
    output logic                                                         file_valid_o,
    output logic                                                         file_beat_o,
    output logic                                                         file_copy_o,
    output crossing_ctx_t                                                file_ctx_o,
    output logic          [   ENGINES-1:0][  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_a_o,
    output logic          [   ENGINES-1:0][  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_b_o,
    output logic          [   ENGINES-1:0][NUM_FEATURES-1:0]             file_wr_o,
    output logic          [   ENGINES-1:0][NUM_FEATURES-1:0]             file_sel_b_o,
    output logic          [   ENGINES-1:0][NUM_FEATURES-1:0]             file_zero_o,
    input  windows_t      [   ENGINES-1:0][             1:0]             windows_i
);

  ashl_feat_if feat_bus ();
  ashl_feature_file_if #(.ENGINES(ENGINES)) ffile_bus ();

  assign feat_bus.valid = feat_valid_i;
  assign feat_bus.beat = feat_beat_i;
  assign feat_bus.ctx = feat_ctx_i;
  assign feat_bus.feature = feat_feature_i;

  assign file_valid_o = ffile_bus.valid;
  assign file_beat_o = ffile_bus.beat;
  assign file_copy_o = ffile_bus.copy;
  assign file_ctx_o = ffile_bus.ctx;
  assign file_lane_a_o = ffile_bus.lane_a;
  assign file_lane_b_o = ffile_bus.lane_b;
  assign file_wr_o = ffile_bus.wr;
  assign file_sel_b_o = ffile_bus.sel_b;
  assign file_zero_o = ffile_bus.zero;
  assign ffile_bus.windows = windows_i;

  ashl_bcast #(
      .ENGINES(ENGINES)
  ) u_bcast (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_ni),
      .feat        (feat_bus),
      .feature_file(ffile_bus)
  );

endmodule
