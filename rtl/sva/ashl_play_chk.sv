// Assertions of the playback injector, bound into every ashl_mon_play
module ashl_play_chk
  import ashl_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  dp_rst_ni,
    input logic                  req_i,
    input logic                  take_i,
    input logic                  ack_i,
    input logic                  err_i,
    input logic                  we_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic                  load_i,
    input logic                  issue_i,
    input logic [WORD_IDX_W-1:0] issue_word_i,
    input logic                  frame_go_i,
    input logic                  armed_i,
    input logic                  out_sel_i,
    input logic                  play_sel_i,
    input logic                  out_sof_i,
    input logic                  done_i,
    input logic [ NUM_LANES-1:0] link_valid_o,
    input logic [ NUM_LANES-1:0] link_sof_o
);

  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  logic any_reset;
  assign any_reset = !rst_ni || !dp_rst_ni;

  // Register page handshake
  a_take_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |=> ack_i);

  a_ack_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> $past(take_i));

  a_err_with_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_i |-> ack_i);

  a_req_dropped_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |=> !req_i);

  a_rdata_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i && (err_i || $past(
      we_i
  )) |-> rdata_i == '0);

  a_take_is_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> req_i);

  // Image port
  a_ram_one_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && issue_i));

  a_load_while_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !armed_i && !out_sel_i);

  a_read_while_on :
  assert property (@(posedge clk_i) disable iff (any_reset) issue_i |-> armed_i || out_sel_i);

  // Back-to-back frames
  a_frames_back_to_back :
  assert property (@(posedge clk_i) disable iff (any_reset)
      frame_go_i && issue_i |-> issue_word_i == LAST_WORD);

  // Output shape while playing
  a_valid_while_playing :
  assert property (@(posedge clk_i) disable iff (any_reset) out_sel_i |-> link_valid_o == '1);

  a_sof_all_lanes :
  assert property (@(posedge clk_i) disable iff (any_reset)
      out_sel_i |-> link_sof_o == '0 || link_sof_o == '1);

  a_play_starts_on_sof :
  assert property (@(posedge clk_i) disable iff (any_reset) $rose(out_sel_i) |-> out_sof_i);

  a_sof_once :
  assert property (@(posedge clk_i) disable iff (any_reset)
      out_sel_i && out_sof_i |=> !out_sof_i [* FRAME_WORDS - 1]);

  a_sof_period :
  assert property (@(posedge clk_i) disable iff (any_reset)
      out_sel_i && out_sof_i |-> ##FRAME_WORDS (out_sof_i || !out_sel_i));

  a_play_holds_until_done :
  assert property (@(posedge clk_i) disable iff (any_reset) out_sel_i && !done_i |=> out_sel_i);

  a_done_on_word_10 :
  assert property (@(posedge clk_i) disable iff (any_reset) done_i |-> out_sel_i && $past(
      out_sof_i, FRAME_WORDS - 1
  ));

  a_done_ends_play :
  assert property (@(posedge clk_i) disable iff (any_reset) done_i |=> !out_sel_i && !done_i);

  a_armed_or_running :
  assert property (@(posedge clk_i) disable iff (any_reset) !(armed_i && out_sel_i));

  // Nothing played in reset
  // We check the select rather than the ports, because the links change on the
  // clock edge and a compare against them would race.
  a_reset_no_play :
  assert property (@(posedge clk_i) any_reset |-> !play_sel_i && !done_i);

  a_select_follows_state :
  assert property (@(posedge clk_i) play_sel_i == (out_sel_i && !any_reset));

  a_reset_ends_play :
  assert property (@(posedge clk_i) any_reset |=> !out_sel_i && !armed_i && !issue_i);

endmodule

bind ashl_mon_play ashl_play_chk u_play_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dp_rst_ni   (dp_rst_ni),
    .req_i       (req.req),
    .take_i      (take),
    .ack_i       (ack_q),
    .err_i       (err_q),
    .we_i        (req.we),
    .rdata_i     (rdata_q),
    .load_i      (load_q),
    .issue_i     (issue_q),
    .issue_word_i(issue_word_q),
    .frame_go_i  (frame_go),
    .armed_i     (armed_q),
    .out_sel_i   (out_sel_q),
    .play_sel_i  (play_sel),
    .out_sof_i   (out_sof_q),
    .done_i      (done_o),
    .link_valid_o(link_valid_o),
    .link_sof_o  (link_sof_o)
);
