// Flat-port shell around ashl_trk_comb for synthesis and lint
module ashl_trk_comb_syn
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    input logic roads_valid_i,
    input trk_ctx_t roads_ctx_i,
    input road_t [NUM_ROADS-1:0] roads_road_i,
    output logic lists_rd_valid_o,
    output logic [COPY_W-1:0] lists_rd_copy_o,
    input logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] lists_rd_count_i,
    input stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] lists_rd_entry_i,
    output logic slots_valid_o,
    output trk_ctx_t slots_ctx_o,
    output slot_t [NUM_SLOTS-1:0] slots_slot_o
);

  ashl_trk_road_if road_bus ();
  ashl_trk_hits_if hits_bus ();
  ashl_trk_slot_if slot_bus ();

  assign road_bus.valid = roads_valid_i;
  assign road_bus.ctx = roads_ctx_i;
  assign road_bus.road = roads_road_i;

  assign lists_rd_valid_o = hits_bus.rd_valid;
  assign lists_rd_copy_o = hits_bus.rd_copy;
  assign hits_bus.rd_count = lists_rd_count_i;
  assign hits_bus.rd_entry = lists_rd_entry_i;

  assign slots_valid_o = slot_bus.valid;
  assign slots_ctx_o = slot_bus.ctx;
  assign slots_slot_o = slot_bus.slot;

  ashl_trk_comb u_comb (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_ni),
      .roads    (road_bus),
      .lists    (hits_bus),
      .slots    (slot_bus)
  );

endmodule
