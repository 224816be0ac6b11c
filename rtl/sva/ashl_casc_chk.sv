// Assertions for the partial scores of the cascade build
module ashl_casc_chk
  import ashl_pkg::*;
(
    input logic                       clk_i,
    input logic                       dp_rst_ni,
    input logic                       seq_locked_i,
    input logic       [          3:0] wait_i,
    input logic                       own_valid_i,
    input logic       [    XID_W-1:0] own_xid_i,
    input logic       [    GEN_W-1:0] own_gen_i,
    input logic                       out_valid_i,
    input logic       [   CASC_W-1:0] out_data_i,
    input logic                       beat_take_i,
    input logic                       deadline_i,
    input logic       [    XID_W-1:0] next_xid_i,
    input logic                       keep_i,
    input logic                       bypass_i,
    input logic       [    XID_W-1:0] head_xid_i,
    input logic       [CASC_KEEP-1:0] held_i,
    input casc_word_t                 entry_i        [CASC_KEEP],
    input logic                       take_valid_i,
    input logic       [    XID_W-1:0] take_xid_i,
    input logic                       take_present_i,
    input logic       [    XID_W-1:0] take_word_xid_i,
    input logic       [    XID_W-1:0] ring_xid0_i,
    input logic       [    XID_W-1:0] ring_xid1_i
);

  localparam int unsigned SlotW = $clog2(CASC_KEEP);
  localparam int unsigned HistoryLength = CASC_WAIT_MAX + 2;

  logic [1:0] beat;
  logic [SlotW-1:0] slot_new;
  logic [SlotW-1:0] slot_due;

  assign beat = out_data_i[CASC_BEAT_LSB+:2];
  assign slot_new = head_xid_i[SlotW-1:0];
  assign slot_due = next_xid_i[SlotW-1:0];

  // Partial-score port
  a_out_quiet_after_reset :
  assert property (@(posedge clk_i) !dp_rst_ni |=> !out_valid_i);

  a_out_beat_number :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) out_valid_i |-> beat != 2'd3);

  a_out_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) out_valid_i && beat != 2'd0 |-> $past(
      out_valid_i
  ) && $past(
      beat
  ) == beat - 2'd1);

  a_out_beats_complete :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      out_valid_i && beat != 2'd2 |=> out_valid_i && beat == $past(
      beat
  ) + 2'd1);

  a_out_head_with_sums :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      (out_valid_i && beat == 2'd0) == own_valid_i);

  a_out_head_xid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      out_valid_i && beat == 2'd0 |-> out_data_i[XID_W-1:0] == own_xid_i
      && out_data_i[CASC_GEN_LSB+:GEN_W] == own_gen_i
      && (out_data_i[CASC_FLAGS_LSB+:FLAG_W] & ~CASC_SENT_FLAGS) == '0);

  a_out_unused_zero :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      out_valid_i |-> out_data_i[CASC_BEAT_LSB-1:2*XSUM_W] == '0
      && (beat != 2'd0 || out_data_i[2*XSUM_W-1:CASC_GEN_LSB+GEN_W] == '0));

  // Deadline timing
  logic [HistoryLength-1:0] own_history;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      own_history <= '0;
    end else begin
      own_history <= {own_history[HistoryLength-2:0], own_valid_i};
    end
  end

  a_deadline_after_wait :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      deadline_i == own_history[5'(wait_i)+5'd1]);

  a_nothing_before_lock :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      !seq_locked_i |-> !deadline_i && held_i == '0);

  a_empty_after_reset :
  assert property (@(posedge clk_i) !dp_rst_ni |=> held_i == '0 && !take_valid_i);

  // Alignment buffer entries
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      keep_i && !bypass_i && held_i[slot_new] |-> entry_i[slot_new].xid == head_xid_i);

  a_keep_only_locked :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) keep_i |-> seq_locked_i);

  a_taken_input_locked :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_take_i && !seq_locked_i |=> seq_locked_i);

  for (genvar e = 0; e < CASC_KEEP; e++) begin : g_entry
    a_held_in_window :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
        held_i[e] |-> entry_i[e].xid - next_xid_i < XID_W'(CASC_KEEP)
        && entry_i[e].xid[SlotW-1:0] == SlotW'(e));
  end

  a_emptied_at_deadline :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) deadline_i |=> !held_i[$past(
      slot_due
  )]);

  // Kept word accounting
  int unsigned kept_count;
  int unsigned done_count;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      kept_count <= 0;
      done_count <= 0;
    end else begin
      kept_count <= kept_count + 32'(keep_i);
      done_count <= done_count + 32'(bypass_i) + 32'(deadline_i && held_i[slot_due])
          + 32'(keep_i && !bypass_i && held_i[slot_new]);
    end
  end

  a_words_accounted :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      kept_count == done_count + 32'($countones(
      held_i
  )));

  // Taken word matches deadline
  a_take_own_crossing :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      take_valid_i |-> (take_xid_i[0] ? ring_xid1_i : ring_xid0_i) == take_xid_i);

  a_take_word_crossing :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      take_valid_i && take_present_i |-> take_word_xid_i == take_xid_i);

endmodule

bind ashl_score_casc ashl_casc_chk u_casc_chk (
    .clk_i          (clk_i),
    .dp_rst_ni      (dp_rst_ni),
    .seq_locked_i   (seq_locked_i),
    .wait_i         (wait_i),
    .own_valid_i    (own_valid_i),
    .own_xid_i      (own_ctx_i.xid),
    .own_gen_i      (own_gen_i),
    .out_valid_i    (casc_out_valid_o),
    .out_data_i     (casc_out_data_o),
    .beat_take_i    (u_align.beat_take),
    .deadline_i     (u_align.deadline),
    .next_xid_i     (u_align.next_xid_q),
    .keep_i         (u_align.keep),
    .bypass_i       (u_align.bypass),
    .head_xid_i     (u_align.head_xid_q),
    .held_i         (u_align.held_q),
    .entry_i        (u_align.entry_q),
    .take_valid_i   (take_valid),
    .take_xid_i     (take_xid),
    .take_present_i (take_present),
    .take_word_xid_i(take_word.xid),
    .ring_xid0_i    (own_q[0].ctx.xid),
    .ring_xid1_i    (own_q[1].ctx.xid)
);
