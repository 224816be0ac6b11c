// Flat-port shell around ashl_lat for synthesis
module ashl_lat_syn
  import ashl_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         dp_rst_ni,
    input  cfg_t                                         cfg_i,
    output logic                                         link_flagged_o,
    output logic                                         model_sbe_o,
    output logic                                         model_dbe_o,
    output logic                                         missing_o,
    output logic                                         xform_flagged_o,
    output logic                                         cascade_error_o,
    input  logic                                         seq_t0_i,
    input  logic          [      XID_W-1:0]              seq_xid_i,
    input  logic                                         dec_valid_i,
    input  crossing_ctx_t                                dec_ctx_i,
    input  logic          [      GEN_W-1:0]              dec_gen_i,
    input  logic          [   NUM_TRIG-1:0]              dec_trig_i,
    input  logic                                         dec_accept_i,
    input  logic          [   NUM_TRIG-1:0]              dec_candidate_i,
    input  logic          [NUM_CLASSES-1:0][SCORE_W-1:0] dec_score_i,
    input  logic          [NUM_CLASSES-1:0][  OUT_W-1:0] dec_out_i,
    output logic                                         dec_valid_o,
    output logic          [ DEC_WORD_W-1:0]              dec_word_o,
    output logic                                         mon_valid_o,
    output logic                                         mon_sop_o,
    output logic          [      MON_W-1:0]              mon_data_o,
    output logic                                         rel_valid_o,
    output logic          [ DEC_WORD_W-1:0]              rel_word_o,
    output logic          [      GEN_W-1:0]              rel_gen_o,
    output logic          [   NUM_TRIG-1:0]              rel_candidate_o,
    output logic          [NUM_CLASSES-1:0][SCORE_W-1:0] rel_score_o,
    output logic          [NUM_CLASSES-1:0][  OUT_W-1:0] rel_out_o
);

  ashl_csr_if csr_bus ();
  ashl_seq_if seq_bus ();
  ashl_dec_if dec_bus ();
  ashl_release_if rel_bus ();

  assign csr_bus.cfg = cfg_i;
  assign link_flagged_o = csr_bus.link_flagged;
  assign model_sbe_o = csr_bus.model_sbe;
  assign model_dbe_o = csr_bus.model_dbe;
  assign missing_o = csr_bus.missing;
  assign xform_flagged_o = csr_bus.xform_flagged;
  assign cascade_error_o = csr_bus.cascade_error;

  assign seq_bus.t0 = seq_t0_i;
  assign seq_bus.xid = seq_xid_i;

  assign dec_bus.valid = dec_valid_i;
  assign dec_bus.ctx = dec_ctx_i;
  assign dec_bus.gen = dec_gen_i;
  assign dec_bus.trig = dec_trig_i;
  assign dec_bus.accept = dec_accept_i;
  assign dec_bus.candidate = dec_candidate_i;
  assign dec_bus.score = dec_score_i;
  assign dec_bus.out = dec_out_i;

  assign rel_valid_o = rel_bus.valid;
  assign rel_word_o = rel_bus.word;
  assign rel_gen_o = rel_bus.gen;
  assign rel_candidate_o = rel_bus.candidate;
  assign rel_score_o = rel_bus.score;
  assign rel_out_o = rel_bus.out;

  ashl_lat u_lat (
      .clk_i      (clk_i),
      .dp_rst_ni  (dp_rst_ni),
      .csr        (csr_bus),
      .seq        (seq_bus),
      .dec        (dec_bus),
      .dec_valid_o(dec_valid_o),
      .dec_word_o (dec_word_o),
      .mon_valid_o(mon_valid_o),
      .mon_sop_o  (mon_sop_o),
      .mon_data_o (mon_data_o),
      .releases   (rel_bus)
  );

endmodule
