// Assertions for the spy buffer
module ashl_mon_spy_chk
  import ashl_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             dp_rst_ni,
    input logic             feat_valid_i,
    input logic             feat_beat_i,
    input logic [XID_W-1:0] feat_xid_i,
    input logic             rel_valid_i,
    input logic [      3:0] rel_nibble_i,
    input logic [      1:0] state_i,
    input logic [      4:0] count_i,
    input logic [      3:0] remaining_i,
    input logic             frozen_i,
    input logic             ctrl_cmd_i,
    input logic             arm_i,
    input logic             soft_reset_start_i,
    input logic             feat_write_i,
    input logic             tail_write_i,
    input logic             read_i,
    input logic             feat_half_i,
    input logic [     15:0] record_half_i,
    input logic [XID_W-1:0] newest_i
);

  localparam logic [1:0] Idle = 2'd0;
  localparam logic [1:0] Armed = 2'd1;
  localparam logic [1:0] Triggered = 2'd2;
  localparam logic [1:0] Frozen = 2'd3;

  // One-port memories
  a_read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !feat_write_i && !tail_write_i);

  a_read_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> state_i == Frozen);

  a_record_recording :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_write_i |-> state_i == Armed || state_i == Triggered || arm_i);

  // Feature ring
  // Beat pairs of a crossing must land after the release of the crossing 16 slots
  // earlier and before their release, because the ring holds one crossing per
  // ID nibble and half.
  logic [SPY_RECORDS-1:0] live_q;
  logic [3:0] feat_nibble;
  logic [3:0] rel_nibble;

  assign feat_nibble = feat_xid_i[3:0];
  assign rel_nibble  = rel_nibble_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dp_rst_ni) begin
      live_q <= '0;
    end else begin
      if (rel_valid_i) live_q[rel_nibble] <= 1'b0;
      if (feat_valid_i && !feat_beat_i) live_q[feat_nibble] <= 1'b1;
    end
  end

  a_beats_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
      feat_valid_i && !feat_beat_i |=> feat_valid_i && feat_beat_i && feat_xid_i == $past(
      feat_xid_i
  ));

  a_ring_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
      feat_valid_i && !feat_beat_i |-> !live_q[feat_nibble] || (rel_valid_i && rel_nibble == feat_nibble));

  a_features_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
      rel_valid_i |-> live_q[rel_nibble]);

  // Record count
  a_count_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_i <= 5'(SPY_RECORDS));

  a_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && count_i != $past(
      count_i
  ) |-> count_i == $past(
      count_i
  ) + 1'b1 || count_i == '0 || ($past(
      arm_i
  ) && count_i == 5'd1));

  // State transitions
  a_triggered_remaining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_i == Triggered |-> remaining_i != '0);

  a_freeze_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frozen_i |-> tail_write_i && (state_i != Frozen || arm_i));

  a_frozen_by_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_i == Frozen && $past(
      state_i
  ) != Frozen |-> $past(
      frozen_i
  ));

  a_armed_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_i == Armed && $past(
      state_i
  ) != Armed |-> $past(
      arm_i
  ));

  a_idle_left_by_arm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $past(
      state_i
  ) == Idle && !$past(
      arm_i
  ) |-> state_i == Idle);

  a_freeze_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_i && !ctrl_cmd_i |=> state_i == Frozen);

  a_frozen_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $past(
      state_i
  ) == Frozen && !$past(
      ctrl_cmd_i
  ) |-> state_i == Frozen);

  // Frozen record
  logic [SPY_RECORDS-1:0] in_record;

  always_comb begin
    for (int n = 0; n < SPY_RECORDS; n++) begin
      in_record[n] = 5'(newest_i[3:0] - 4'(n)) < count_i;
    end
  end

  a_frozen_ring_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == Frozen && !arm_i && feat_valid_i && in_record[feat_nibble] |->
      feat_half_i != record_half_i[feat_nibble]);

  a_frozen_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      state_i
  ) == Frozen && !$past(
      arm_i
  ) && state_i == Frozen |-> $stable(
      record_half_i
  ) && $stable(
      newest_i
  ) && $stable(
      count_i
  ));

  a_soft_reset_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $past(
      soft_reset_start_i
  ) |-> state_i == Idle || state_i == Frozen);

endmodule

bind ashl_mon_spy ashl_mon_spy_chk u_spy_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dp_rst_ni         (dp_rst_ni),
    .feat_valid_i      (feat.valid),
    .feat_beat_i       (feat.beat),
    .feat_xid_i        (feat.ctx.xid),
    .rel_valid_i       (releases.valid),
    .rel_nibble_i      (rel_xid[3:0]),
    .state_i           (state_q),
    .count_i           (count_q),
    .remaining_i       (remaining_q),
    .frozen_i          (frozen_o),
    .ctrl_cmd_i        (arm_cmd_q || force_cmd_q || stop_cmd_q),
    .arm_i             (arm_cmd_q),
    .soft_reset_start_i(soft_reset_start),
    .feat_write_i      (feat.valid),
    .tail_write_i      (recording),
    .read_i            (read_issue),
    .feat_half_i       (feat_half),
    .record_half_i     (record_half_q),
    .newest_i          (newest_q)
);
