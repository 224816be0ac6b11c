// Flat-port shell around ashl_mon for synthesis
module ashl_mon_syn
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              dp_rst_ni,
    input  logic                                              req_req_i,
    input  logic                                              req_we_i,
    input  logic          [      AXI_ADDR_W-1:0]              req_addr_i,
    input  logic          [      AXI_DATA_W-1:0]              req_wdata_i,
    output logic                                              req_ack_o,
    output logic                                              req_err_o,
    output logic          [      AXI_DATA_W-1:0]              req_rdata_o,
    input  cfg_t                                              cfg_i,
    output logic                                              rate_done_o,
    output logic                                              spy_frozen_o,
    output logic                                              pb_done_o,
    input  logic                                              seq_locked_i,
    input  logic                                              seq_slot_start_i,
    input  logic          [           XID_W-1:0]              seq_slot_xid_i,
    input  logic                                              feat_valid_i,
    input  logic                                              feat_beat_i,
    input  crossing_ctx_t                                     feat_ctx_i,
    input  logic          [      FEAT_UNITS-1:0][ FEAT_W-1:0] feat_feature_i,
    input  logic                                              rel_valid_i,
    input  logic          [      DEC_WORD_W-1:0]              rel_word_i,
    input  logic          [           GEN_W-1:0]              rel_gen_i,
    input  logic          [        NUM_TRIG-1:0]              rel_candidate_i,
    input  logic          [     NUM_CLASSES-1:0][SCORE_W-1:0] rel_score_i,
    input  logic          [     NUM_CLASSES-1:0][  OUT_W-1:0] rel_out_i,
    input  logic          [NUM_LANES*LANE_W-1:0]              link_data_i,
    input  logic          [       NUM_LANES-1:0]              link_valid_i,
    input  logic          [       NUM_LANES-1:0]              link_sof_i,
    output logic          [NUM_LANES*LANE_W-1:0]              link_data_o,
    output logic          [       NUM_LANES-1:0]              link_valid_o,
    output logic          [       NUM_LANES-1:0]              link_sof_o
);

  ashl_reg_request_if req_bus ();
  ashl_csr_if csr_bus ();
  ashl_seq_if seq_bus ();
  ashl_feat_if feat_bus ();
  ashl_release_if rel_bus ();

  assign req_bus.req = req_req_i;
  assign req_bus.we = req_we_i;
  assign req_bus.addr = req_addr_i;
  assign req_bus.wdata = req_wdata_i;
  assign req_ack_o = req_bus.ack;
  assign req_err_o = req_bus.err;
  assign req_rdata_o = req_bus.rdata;

  assign csr_bus.cfg = cfg_i;
  assign rate_done_o = csr_bus.rate_done;
  assign spy_frozen_o = csr_bus.spy_frozen;
  assign pb_done_o = csr_bus.pb_done;

  assign seq_bus.locked = seq_locked_i;
  assign seq_bus.slot_start = seq_slot_start_i;
  assign seq_bus.slot_xid = seq_slot_xid_i;

  assign feat_bus.valid = feat_valid_i;
  assign feat_bus.beat = feat_beat_i;
  assign feat_bus.ctx = feat_ctx_i;
  assign feat_bus.feature = feat_feature_i;

  assign rel_bus.valid = rel_valid_i;
  assign rel_bus.word = rel_word_i;
  assign rel_bus.gen = rel_gen_i;
  assign rel_bus.candidate = rel_candidate_i;
  assign rel_bus.score = rel_score_i;
  assign rel_bus.out = rel_out_i;

  ashl_mon #(
      .CASCADE(CASCADE)
  ) u_mon (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_ni),
      .req         (req_bus),
      .csr         (csr_bus),
      .seq         (seq_bus),
      .feat        (feat_bus),
      .releases    (rel_bus),
      .link_data_i (link_data_i),
      .link_valid_i(link_valid_i),
      .link_sof_i  (link_sof_i),
      .link_data_o (link_data_o),
      .link_valid_o(link_valid_o),
      .link_sof_o  (link_sof_o)
  );

endmodule
