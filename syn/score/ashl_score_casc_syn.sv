// Flat-port wrapper so the cascade build of the score accumulator can be timed on its own
module ashl_score_casc_syn
  import ashl_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         dp_rst_ni,
    input  logic                                                         seq_locked_i,
    input  logic                                                         marker_i,
    input  logic          [      XID_W-1:0]                              marker_xid_i,
    input  logic                                                         casc_ignore_i,
    input  logic          [            3:0]                              casc_wait_i,
    input  logic                                                         casc_in_valid_i,
    input  logic          [     CASC_W-1:0]                              casc_in_data_i,
    output logic                                                         casc_out_valid_o,
    output logic          [     CASC_W-1:0]                              casc_out_data_o,
    input  logic                                                         esum_valid_i,
    input  crossing_ctx_t                                                esum_ctx_i,
    input  logic          [NUM_ENGINES-1:0][NUM_CLASSES-1:0][ESUM_W-1:0] esum_i,
    input  logic                                                         load_wr_valid_i,
    input  logic                                                         load_rd_valid_i,
    input  logic                                                         load_bank_i,
    input  logic          [ITEM_ADDR_W-1:0]                              load_addr_i,
    input  logic          [     PAIR_W-1:0]                              load_wdata_i,
    input  logic          [    CHECK_W-1:0]                              load_wcheck_i,
    output logic          [     PAIR_W-1:0]                              load_rdata_o,
    output logic          [    CHECK_W-1:0]                              load_rcheck_o,
    output logic          [      GEN_W-1:0]                              gen_active_o,
    output logic                                                         score_valid_o,
    output crossing_ctx_t                                                score_ctx_o,
    output logic          [      GEN_W-1:0]                              score_gen_o,
    output logic          [NUM_CLASSES-1:0][    SCORE_W-1:0]             score_score_o,
    output logic          [NUM_CLASSES-1:0][     XSUM_W-1:0]             score_xsum_o
);

  ashl_engine_sum_if esum_bus ();
  ashl_load_if load_bus ();
  ashl_score_if score_bus ();

  assign esum_bus.valid = esum_valid_i;
  assign esum_bus.ctx = esum_ctx_i;
  assign esum_bus.class_sum = esum_i;

  assign load_bus.wr_valid = load_wr_valid_i;
  assign load_bus.rd_valid = load_rd_valid_i;
  assign load_bus.bank = load_bank_i;
  assign load_bus.addr = load_addr_i;
  assign load_bus.wdata = load_wdata_i;
  assign load_bus.wcheck = load_wcheck_i;
  assign load_rdata_o = load_bus.rdata_score;
  assign load_rcheck_o = load_bus.rcheck_score;
  assign gen_active_o = load_bus.gen_active;

  assign score_valid_o = score_bus.valid;
  assign score_ctx_o = score_bus.ctx;
  assign score_gen_o = score_bus.gen;
  assign score_score_o = score_bus.score;
  assign score_xsum_o = score_bus.exact_sum;

  ashl_score #(
      .CASCADE(1'b1)
  ) u_score (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dp_rst_ni       (dp_rst_ni),
      .seq_locked_i    (seq_locked_i),
      .marker_i        (marker_i),
      .marker_xid_i    (marker_xid_i),
      .casc_ignore_i   (casc_ignore_i),
      .casc_wait_i     (casc_wait_i),
      .casc_in_valid_i (casc_in_valid_i),
      .casc_in_data_i  (casc_in_data_i),
      .casc_out_valid_o(casc_out_valid_o),
      .casc_out_data_o (casc_out_data_o),
      .engine_sums     (esum_bus),
      .load            (load_bus),
      .score           (score_bus)
  );

endmodule
