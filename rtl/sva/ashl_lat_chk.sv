// Assertions for the latency controller
module ashl_lat_chk
  import ashl_pkg::*;
#(
    parameter int SLOT_DEPTH = 16,
    parameter int DEC_DEPTH  = 16
) (
    input logic             clk_i,
    input logic             dp_rst_ni,
    input logic             t0_i,
    input logic [XID_W-1:0] xid_i,
    input logic [LAT_W-1:0] latency_i,
    input logic             slot_push_i,
    input logic             slot_pop_i,
    input logic             slot_empty_i,
    input logic [XID_W-1:0] slot_head_xid_i,
    input logic             dec_push_i,
    input logic [XID_W-1:0] dec_push_xid_i,
    input logic             dec_pop_i,
    input logic             dec_empty_i,
    input logic             matched_i,
    input logic             dec_valid_i,
    input logic [XID_W-1:0] dec_xid_i,
    input logic             mon_valid_i,
    input logic             mon_sop_i,
    input logic [      5:0] events_i
);

  // T0 and ID history
  logic [L_MAX-1:0]            t0_history;
  logic [L_MAX-1:0][XID_W-1:0] xid_history;
  logic [LAT_W-1:0]            back;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      t0_history <= '0;
    end else begin
      t0_history <= {t0_history[L_MAX-2:0], t0_i};
    end
    xid_history <= {xid_history[L_MAX-2:0], xid_i};
  end

  assign back = latency_i - LAT_W'(1);

  // Queue occupancy
  int slot_count;
  int dec_count;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      slot_count <= 0;
      dec_count  <= 0;
    end else begin
      slot_count <= slot_count + int'(slot_push_i) - int'(slot_pop_i);
      dec_count  <= dec_count + int'(dec_push_i) - int'(dec_pop_i);
    end
  end

  a_slot_no_overflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      slot_push_i && !slot_pop_i |-> slot_count < SLOT_DEPTH);

  a_slot_no_underflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slot_pop_i |-> slot_count > 0);

  a_slot_empty_flag :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slot_empty_i == (slot_count == 0));

  a_dec_no_overflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      dec_push_i && !dec_pop_i |-> dec_count < DEC_DEPTH);

  a_dec_no_underflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) dec_pop_i |-> dec_count > 0);

  a_dec_empty_flag :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) dec_empty_i == (dec_count == 0));

  // Decisions behind their slots
  // We rule out a decision pushed in cycle c whose ID is newer than the T0 of cycle
  // c - PushAt. It would hold the head back and release the crossings behind it as
  // missing. The cascade build pushes later, which is allowed.
  localparam int unsigned PushAt = L_MIN - LAT_LAT;

  logic             ref_valid;
  logic [XID_W-1:0] ref_xid;
  logic [XID_W-1:0] push_ahead;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      ref_valid <= 1'b0;
      ref_xid   <= '0;
    end else if (t0_history[PushAt-2]) begin
      ref_valid <= 1'b1;
      ref_xid   <= xid_history[PushAt-2];
    end
  end

  assign push_ahead = dec_push_xid_i - ref_xid;

  a_dec_not_ahead :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      dec_push_i |-> ref_valid && (push_ahead == '0 || push_ahead[XID_W-1]));

  // Matched release
  // We index the pushed decisions by the low ID nibble, which is unique among the
  // waiting slots.
  logic [SLOT_DEPTH-1:0]            decided;
  logic [SLOT_DEPTH-1:0][XID_W-1:0] decided_xid;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      decided <= '0;
    end else begin
      if (slot_pop_i) decided[slot_head_xid_i[3:0]] <= 1'b0;
      if (dec_push_i) decided[dec_push_xid_i[3:0]] <= 1'b1;
    end
    if (dec_push_i) decided_xid[dec_push_xid_i[3:0]] <= dec_push_xid_i;
  end

  a_release_matched :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      slot_pop_i && decided[slot_head_xid_i[3:0]]
      && decided_xid[slot_head_xid_i[3:0]] == slot_head_xid_i |-> matched_i);

  // Release time and ID
  a_release_at_latency :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) dec_valid_i == t0_history[back]);

  a_release_xid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      dec_valid_i |-> dec_xid_i == xid_history[back]);

  // Monitoring beat framing
  a_mon_sop_with_release :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) mon_sop_i == dec_valid_i);

  a_mon_sop_valid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) mon_sop_i |-> mon_valid_i);

  a_mon_contiguous :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      mon_sop_i |=> (mon_valid_i && !mon_sop_i) ##1 (mon_valid_i && !mon_sop_i));

  a_mon_three_beats :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) mon_valid_i && !mon_sop_i && !$past(
      mon_sop_i
  ) |-> $past(
      mon_valid_i, 2
  ) && $past(
      mon_sop_i, 2
  ));

  // Events only with a release
  a_events_with_release :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) (events_i != '0) |-> dec_valid_i);

endmodule

bind ashl_lat ashl_lat_chk #(
    .SLOT_DEPTH(SlotDepth),
    .DEC_DEPTH (DecDepth)
) u_lat_chk (
    .clk_i(clk_i),
    .dp_rst_ni(dp_rst_ni),
    .t0_i(seq.t0),
    .xid_i(seq.xid),
    .latency_i(csr.cfg.latency),
    .slot_push_i(slot_push),
    .slot_pop_i(slot_pop),
    .slot_empty_i(slot_empty),
    .slot_head_xid_i(slot_head.xid),
    .dec_push_i(dec_push),
    .dec_push_xid_i(dec.ctx.xid),
    .dec_pop_i(dec_pop),
    .dec_empty_i(dec_empty),
    .matched_i(matched),
    .dec_valid_i(dec_valid_o),
    .dec_xid_i(dec_word_o[DEC_WORD_W-1-:XID_W]),
    .mon_valid_i(mon_valid_o),
    .mon_sop_i(mon_sop_o),
    .events_i({
      csr.link_flagged,
      csr.model_sbe,
      csr.model_dbe,
      csr.missing,
      csr.xform_flagged,
      csr.cascade_error
    })
);
