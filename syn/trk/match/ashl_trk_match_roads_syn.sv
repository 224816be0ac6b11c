// Flat-port shell around the road list of the pattern matcher, for synthesis and lint
module ashl_trk_match_roads_syn
  import ashl_trk_pkg::*;
#(
    parameter int unsigned GROUPS = 16,
    parameter int unsigned LANES  = 8
) (
    input logic clk_i,
    input logic dp_rst_ni,
    input trk_ctx_t ctx_i,
    input logic look_valid_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] look_beat_i,
    input logic [GROUPS-1:0][LANES-1:0] look_match_i,
    input logic [GROUPS-1:0] look_sbe_i,
    input logic [GROUPS-1:0] look_dbe_i,
    input logic [GROUPS-1:0][LANES-1:0] pack_valid_i,
    input logic [GROUPS-1:0][LANES-1:0][$clog2(LANES)-1:0] pack_lane_i,
    input pattern_t [GROUPS-1:0][LANES-1:0] pack_word_i,
    input logic [GROUPS-1:0][LANES-1:0][NUM_LAYERS-1:0] pack_hits_i,
    output logic roads_valid_o,
    output trk_ctx_t roads_ctx_o,
    output road_t [NUM_ROADS-1:0] roads_road_o
);

  ashl_trk_road_if road_bus ();

  assign roads_valid_o = road_bus.valid;
  assign roads_ctx_o   = road_bus.ctx;
  assign roads_road_o  = road_bus.road;

  ashl_trk_match_roads #(
      .GROUPS(GROUPS),
      .LANES (LANES)
  ) u_roads (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_ni),
      .ctx_i       (ctx_i),
      .look_valid_i(look_valid_i),
      .look_beat_i (look_beat_i),
      .look_match_i(look_match_i),
      .look_sbe_i  (look_sbe_i),
      .look_dbe_i  (look_dbe_i),
      .pack_valid_i(pack_valid_i),
      .pack_lane_i (pack_lane_i),
      .pack_word_i (pack_word_i),
      .pack_hits_i (pack_hits_i),
      .roads       (road_bus)
  );

endmodule
