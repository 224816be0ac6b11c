// Flat-port wrapper so the transform can be linted and timed on its own
module ashl_xform_syn
  import ashl_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         dp_rst_ni,
    input  logic                                         score_valid_i,
    input  crossing_ctx_t                                score_ctx_i,
    input  logic          [      GEN_W-1:0]              score_gen_i,
    input  logic          [NUM_CLASSES-1:0][SCORE_W-1:0] score_score_i,
    input  logic          [NUM_CLASSES-1:0][ XSUM_W-1:0] score_xsum_i,
    input  logic                                         load_wr_valid_i,
    input  logic                                         load_rd_valid_i,
    input  logic                                         load_bank_i,
    input  logic          [ITEM_ADDR_W-1:0]              load_addr_i,
    input  logic          [     PAIR_W-1:0]              load_wdata_i,
    input  logic          [    CHECK_W-1:0]              load_wcheck_i,
    output logic          [     PAIR_W-1:0]              load_rdata_o,
    output logic          [    CHECK_W-1:0]              load_rcheck_o,
    output logic                                         xout_valid_o,
    output crossing_ctx_t                                xout_ctx_o,
    output logic          [      GEN_W-1:0]              xout_gen_o,
    output logic          [NUM_CLASSES-1:0][SCORE_W-1:0] xout_score_o,
    output logic          [NUM_CLASSES-1:0][  OUT_W-1:0] xout_out_o
);

  ashl_score_if score_bus ();
  ashl_load_if load_bus ();
  ashl_xform_out_if xout_bus ();

  assign score_bus.valid = score_valid_i;
  assign score_bus.ctx = score_ctx_i;
  assign score_bus.gen = score_gen_i;
  assign score_bus.score = score_score_i;
  assign score_bus.exact_sum = score_xsum_i;

  assign load_bus.wr_valid = load_wr_valid_i;
  assign load_bus.rd_valid = load_rd_valid_i;
  assign load_bus.bank = load_bank_i;
  assign load_bus.addr = load_addr_i;
  assign load_bus.wdata = load_wdata_i;
  assign load_bus.wcheck = load_wcheck_i;
  assign load_rdata_o = load_bus.rdata_xform;
  assign load_rcheck_o = load_bus.rcheck_xform;

  assign xout_valid_o = xout_bus.valid;
  assign xout_ctx_o = xout_bus.ctx;
  assign xout_gen_o = xout_bus.gen;
  assign xout_score_o = xout_bus.score;
  assign xout_out_o = xout_bus.out;

  ashl_xform u_xform (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .score    (score_bus),
      .load     (load_bus),
      .xform_out(xout_bus)
  );

endmodule
