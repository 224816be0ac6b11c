// Assertions for the decision unit
module ashl_dec_chk
  import ashl_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   dp_rst_ni,
    input logic                                   xout_valid_i,
    input logic                                   menu_commit_i,
    input logic                                   menu_pending_i,
    input logic                                   commit_i,
    input trig_cfg_t [NUM_TRIG-1:0]               active_menu_i,
    input logic                                   s1_valid_i,
    input logic      [  FLAG_W-1:0]               s1_flags_i,
    input logic      [NUM_TRIG-1:0][PRESCALE_W:0] acc_i,
    input logic                                   dec_valid_i,
    input logic      [NUM_TRIG-1:0]               trig_i,
    input logic                                   accept_i
);

  // Fixed latency
  a_latency_fixed :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      xout_valid_i |-> ##LAT_DEC dec_valid_i);

  a_no_extra_decision :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) dec_valid_i |-> $past(
      xout_valid_i, LAT_DEC
  ));

  a_accept_is_or :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) dec_valid_i |-> accept_i == (|trig_i));

  // Flagged crossings keep the accumulators
  a_flagged_keeps_acc :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      s1_valid_i && (s1_flags_i != '0) && !commit_i |=> acc_i == $past(
      acc_i
  ));

  // Accumulators below their factor
  for (genvar b = 0; b < NUM_TRIG; b++) begin : g_acc
    logic [PRESCALE_W:0] factor;

    assign factor = (active_menu_i[b].prescale < PRESCALE_W'(PRESCALE_ONE)) ?
        (PRESCALE_W + 1)'(PRESCALE_ONE) : (PRESCALE_W + 1)'(active_menu_i[b].prescale);

    a_acc_below_factor :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni) acc_i[b] < factor);
  end

  // Menu commit handshake
  a_pending_after_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      menu_commit_i && !menu_pending_i |=> menu_pending_i);

  a_pending_clears_on_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      menu_pending_i && xout_valid_i && dp_rst_ni |=> !menu_pending_i);

  a_pending_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      menu_pending_i && !(xout_valid_i && dp_rst_ni) |=> menu_pending_i);

endmodule

bind ashl_dec ashl_dec_chk u_dec_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dp_rst_ni     (dp_rst_ni),
    .xout_valid_i  (xform_out.valid),
    .menu_commit_i (csr.menu_commit),
    .menu_pending_i(menu_pending_q),
    .commit_i      (commit),
    .active_menu_i (active_menu),
    .s1_valid_i    (s1_valid),
    .s1_flags_i    (s1_ctx.flags),
    .acc_i         (acc_q),
    .dec_valid_i   (dec.valid),
    .trig_i        (dec.trig),
    .accept_i      (dec.accept)
);
