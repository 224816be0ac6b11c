// Assertions of the link receiver, bound into every ashl_rx
module ashl_rx_chk
  import ashl_pkg::*;
#(
    parameter int unsigned PTR_W = 4
) (
    input logic                  clk_i,
    input logic                  dp_rst_ni,
    input logic                  locked_i,
    input logic                  locked_event_i,
    input logic                  slot_start_i,
    input logic [     XID_W-1:0] slot_xid_i,
    input logic                  marker_error_i,
    input logic [ NUM_LANES-1:0] wr_en_i,
    input logic [     PTR_W-1:0] wr_base_i     [NUM_LANES],
    input logic [WORD_IDX_W-1:0] wr_word_i     [NUM_LANES],
    input logic                  rd_active_i,
    input logic [     PTR_W-1:0] rd_base_i,
    input logic [WORD_IDX_W-1:0] rd_word_i,
    input logic                  beat_valid_i,
    input logic                  beat_sof_i,
    input logic                  beat_eof_i,
    input logic [WORD_IDX_W-1:0] beat_word_i,
    input logic [     XID_W-1:0] beat_xid_i,
    input logic                  beat_bank_i,
    input logic                  t0_i,
    input logic [     XID_W-1:0] t0_xid_i,
    input logic [ NUM_LANES-1:0] lane_crc_i,
    input logic [ NUM_LANES-1:0] lane_length_i,
    input logic [ NUM_LANES-1:0] lane_timing_i,
    input logic [ NUM_LANES-1:0] lane_xid_i,
    input logic                  lock_lost_i
);

  localparam int unsigned DEPTH = 2 ** PTR_W;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  // Slot timing
  a_slot_period :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      slot_start_i |=> !slot_start_i [* SLOT_CYCLES - 1] ##1 slot_start_i);

  a_slot_locked :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slot_start_i |-> locked_i);

  logic slot_seen_q;
  logic [XID_W-1:0] slot_xid_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      slot_seen_q <= 1'b0;
    end else if (slot_start_i) begin
      slot_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_start_i) begin
      slot_xid_q <= slot_xid_i;
    end
  end

  a_slot_xid_step :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      slot_start_i && slot_seen_q |-> slot_xid_i == slot_xid_q + 1'b1);

  a_lock_starts_slot :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      locked_event_i |-> slot_start_i && locked_i && !$past(
      locked_i
  ));

  a_lock_held :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) locked_i |=> locked_i);

  a_marker_error_once :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      marker_error_i |=> !marker_error_i [* SLOT_CYCLES - 1]);

  // Beat framing
  a_sof_word :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_sof_i |-> beat_valid_i && beat_word_i == '0);

  a_first_is_sof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_valid_i && beat_word_i == '0 |-> beat_sof_i);

  a_sof_to_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_sof_i |-> ##(FRAME_WORDS - 1) beat_eof_i);

  a_one_sof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_sof_i |=> !beat_sof_i [* FRAME_WORDS - 1]);

  a_eof_word :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_eof_i |-> beat_valid_i && beat_word_i == LAST_WORD);

  a_beats_contiguous :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_valid_i && !beat_eof_i |=> beat_valid_i && beat_word_i == $past(
      beat_word_i
  ) + 1'b1);

  a_ctx_stable :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      beat_valid_i && !beat_eof_i |=> $stable(
      beat_xid_i
  ) && $stable(
      beat_bank_i
  ));

  a_t0_before_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      t0_i |-> ##(LAT_RX) beat_eof_i && beat_xid_i == $past(
      t0_xid_i, LAT_RX
  ));

  a_eof_after_t0 :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) beat_eof_i |-> $past(t0_i, LAT_RX));

  // Lane events on last beat
  logic [NUM_LANES-1:0] lane_any;
  logic lane_event;

  assign lane_any   = lane_crc_i | lane_length_i | lane_timing_i | lane_xid_i;
  assign lane_event = lane_any != '0 || lock_lost_i;

  a_lane_events_at_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) lane_event |-> beat_eof_i);

  // Elastic buffers
  // We shadow each entry with the crossing base that wrote it, because the design
  // does not store the base.
  logic [DEPTH-1:0] held_q[NUM_LANES];
  logic [PTR_W-1:0] owner_q[NUM_LANES][DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr[NUM_LANES];
  logic [NUM_LANES-1:0] overflow;
  logic [NUM_LANES-1:0] late_write;
  logic [NUM_LANES-1:0] stale_read;

  assign rd_ptr = rd_base_i + PTR_W'(rd_word_i);

  always_comb begin
    for (int unsigned n = 0; n < NUM_LANES; n++) begin
      wr_ptr[n] = wr_base_i[n] + PTR_W'(wr_word_i[n]);
      overflow[n] = wr_en_i[n] && held_q[n][wr_ptr[n]] && owner_q[n][wr_ptr[n]] != wr_base_i[n];
      late_write[n] = wr_en_i[n] && rd_active_i && wr_base_i[n] == rd_base_i
                   && wr_word_i[n] <= rd_word_i;
      stale_read[n] = rd_active_i && held_q[n][rd_ptr] && owner_q[n][rd_ptr] != rd_base_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      for (int unsigned n = 0; n < NUM_LANES; n++) begin
        held_q[n] <= '0;
      end
    end else begin
      for (int unsigned n = 0; n < NUM_LANES; n++) begin
        if (rd_active_i) begin
          held_q[n][rd_ptr] <= 1'b0;
        end
        if (wr_en_i[n]) begin
          held_q[n][wr_ptr[n]]  <= 1'b1;
          owner_q[n][wr_ptr[n]] <= wr_base_i[n];
        end
      end
    end
  end

  a_ebuf_no_overflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) overflow == '0);

  a_ebuf_no_underflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) late_write == '0);

  a_ebuf_no_stale_read :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) stale_read == '0);

endmodule

bind ashl_rx ashl_rx_chk #(
    .PTR_W(PTR_W)
) u_rx_chk (
    .clk_i         (clk_i),
    .dp_rst_ni     (dp_rst_ni),
    .locked_i      (locked),
    .locked_event_i(locked_event),
    .slot_start_i  (slot_start),
    .slot_xid_i    (slot_xid),
    .marker_error_i(marker_error),
    .wr_en_i       (lane_wr_en),
    .wr_base_i     (lane_wr_base),
    .wr_word_i     (lane_wr_word),
    .rd_active_i   (rd_active),
    .rd_base_i     (rd_base),
    .rd_word_i     (rd_word),
    .beat_valid_i  (beat_valid_q),
    .beat_sof_i    (beat_sof_q),
    .beat_eof_i    (beat_eof_q),
    .beat_word_i   (beat_word_q),
    .beat_xid_i    (beat_ctx_q.xid),
    .beat_bank_i   (beat_ctx_q.bank),
    .t0_i          (t0),
    .t0_xid_i      (t0_xid),
    .lane_crc_i    (lane_kind_q[LANE_ERR_CRC]),
    .lane_length_i (lane_kind_q[LANE_ERR_LENGTH]),
    .lane_timing_i (lane_kind_q[LANE_ERR_TIMING]),
    .lane_xid_i    (lane_kind_q[LANE_ERR_XID]),
    .lock_lost_i   (lock_lost_q)
);
