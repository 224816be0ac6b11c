// Flat-port shell around ashl_dec for synthesis
module ashl_dec_syn
  import ashl_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         dp_rst_ni,
    input  logic          [   NUM_VETO-1:0]              veto_i,
    input  trig_cfg_t     [   NUM_TRIG-1:0]              menu_i,
    input  logic                                         menu_commit_i,
    output logic                                         menu_pending_o,
    output logic          [      XID_W-1:0]              menu_first_xid_o,
    input  logic                                         xout_valid_i,
    input  crossing_ctx_t                                xout_ctx_i,
    input  logic          [      GEN_W-1:0]              xout_gen_i,
    input  logic          [NUM_CLASSES-1:0][SCORE_W-1:0] xout_score_i,
    input  logic          [NUM_CLASSES-1:0][  OUT_W-1:0] xout_out_i,
    output logic                                         dec_valid_o,
    output crossing_ctx_t                                dec_ctx_o,
    output logic          [      GEN_W-1:0]              dec_gen_o,
    output logic          [   NUM_TRIG-1:0]              dec_trig_o,
    output logic                                         dec_accept_o,
    output logic          [   NUM_TRIG-1:0]              dec_candidate_o,
    output logic          [NUM_CLASSES-1:0][SCORE_W-1:0] dec_score_o,
    output logic          [NUM_CLASSES-1:0][  OUT_W-1:0] dec_out_o
);

  ashl_csr_if csr_bus ();
  ashl_xform_out_if xout_bus ();
  ashl_dec_if dec_bus ();

  assign csr_bus.menu = menu_i;
  assign csr_bus.menu_commit = menu_commit_i;
  assign menu_pending_o = csr_bus.menu_pending;
  assign menu_first_xid_o = csr_bus.menu_first_xid;

  assign xout_bus.valid = xout_valid_i;
  assign xout_bus.ctx = xout_ctx_i;
  assign xout_bus.gen = xout_gen_i;
  assign xout_bus.score = xout_score_i;
  assign xout_bus.out = xout_out_i;

  assign dec_valid_o = dec_bus.valid;
  assign dec_ctx_o = dec_bus.ctx;
  assign dec_gen_o = dec_bus.gen;
  assign dec_trig_o = dec_bus.trig;
  assign dec_accept_o = dec_bus.accept;
  assign dec_candidate_o = dec_bus.candidate;
  assign dec_score_o = dec_bus.score;
  assign dec_out_o = dec_bus.out;

  ashl_dec u_dec (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .veto_i   (veto_i),
      .csr      (csr_bus),
      .xform_out(xout_bus),
      .dec      (dec_bus)
  );

endmodule
