// Flat-port shell around ashl_trk_match for synthesis and lint
module ashl_trk_match_syn
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic hits_valid_i,
    input trk_ctx_t hits_ctx_i,
    input logic [NUM_LAYERS-1:0][NUM_SS-1:0] hits_hits_i,
    input trk_scalars_t [1:0] items_scalars_i,
    input trk_scalar_err_t [1:0] items_err_i,
    input trk_load_req_t load_request_i,
    output logic [LOAD_DATA_W-1:0] load_rdata_match_o,
    output logic [LOAD_CHECK_W-1:0] load_rcheck_match_o,
    output logic roads_valid_o,
    output trk_ctx_t roads_ctx_o,
    output road_t [NUM_ROADS-1:0] roads_road_o
);

  ashl_trk_hits_if hits_bus ();
  ashl_trk_items_if items_bus ();
  ashl_trk_load_if load_bus ();
  ashl_trk_road_if road_bus ();

  assign hits_bus.valid = hits_valid_i;
  assign hits_bus.ctx = hits_ctx_i;
  assign hits_bus.hits = hits_hits_i;

  assign items_bus.scalars = items_scalars_i;
  assign items_bus.err = items_err_i;

  assign load_bus.request = load_request_i;
  assign load_rdata_match_o = load_bus.rdata_match;
  assign load_rcheck_match_o = load_bus.rcheck_match;

  assign roads_valid_o = road_bus.valid;
  assign roads_ctx_o = road_bus.ctx;
  assign roads_road_o = road_bus.road;

  ashl_trk_match u_match (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .hits     (hits_bus),
      .items    (items_bus),
      .load     (load_bus),
      .roads    (road_bus)
  );

endmodule
