// Flat-port shell around ashl_feat for synthesis
module ashl_feat_syn
  import ashl_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         dp_rst_ni,
    input  logic                                         obj_valid_i,
    input  logic                                         obj_eof_i,
    input  crossing_ctx_t                                obj_ctx_i,
    input  logic                                         sorted_valid_i,
    input  crossing_ctx_t                                sorted_ctx_i,
    input  obj_t          [  NUM_TYPES-1:0][  TOP_N-1:0] sorted_top_i,
    input  logic          [  NUM_TYPES-1:0][  SUM_W-1:0] sorted_sum_i,
    input  logic          [  NUM_TYPES-1:0][COUNT_W-1:0] sorted_count_i,
    input  logic                                         load_wr_valid_i,
    input  logic                                         load_rd_valid_i,
    input  logic                                         load_bank_i,
    input  logic          [ITEM_ADDR_W-1:0]              load_addr_i,
    input  logic          [     PAIR_W-1:0]              load_wdata_i,
    input  logic          [    CHECK_W-1:0]              load_wcheck_i,
    output logic          [     PAIR_W-1:0]              load_rdata_o,
    output logic          [    CHECK_W-1:0]              load_rcheck_o,
    output logic                                         feat_valid_o,
    output logic                                         feat_beat_o,
    output crossing_ctx_t                                feat_ctx_o,
    output logic          [ FEAT_UNITS-1:0][ FEAT_W-1:0] feat_feature_o
);

  ashl_obj_if obj_bus ();
  ashl_sorted_if sorted_bus ();
  ashl_load_if load_bus ();
  ashl_feat_if feat_bus ();

  assign obj_bus.valid = obj_valid_i;
  assign obj_bus.eof = obj_eof_i;
  assign obj_bus.ctx = obj_ctx_i;

  assign sorted_bus.valid = sorted_valid_i;
  assign sorted_bus.ctx = sorted_ctx_i;
  assign sorted_bus.top = sorted_top_i;
  assign sorted_bus.sum = sorted_sum_i;
  assign sorted_bus.count = sorted_count_i;

  assign load_bus.wr_valid = load_wr_valid_i;
  assign load_bus.rd_valid = load_rd_valid_i;
  assign load_bus.bank = load_bank_i;
  assign load_bus.addr = load_addr_i;
  assign load_bus.wdata = load_wdata_i;
  assign load_bus.wcheck = load_wcheck_i;
  assign load_rdata_o = load_bus.rdata_feat;
  assign load_rcheck_o = load_bus.rcheck_feat;

  assign feat_valid_o = feat_bus.valid;
  assign feat_beat_o = feat_bus.beat;
  assign feat_ctx_o = feat_bus.ctx;
  assign feat_feature_o = feat_bus.feature;

  ashl_feat u_feat (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .obj      (obj_bus),
      .sorted   (sorted_bus),
      .load     (load_bus),
      .feat     (feat_bus)
  );

endmodule
