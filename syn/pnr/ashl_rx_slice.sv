// Receiver slice for layout: the sequencer, one lane and its elastic buffer
module ashl_rx_slice
  import ashl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          dp_rst_ni,
    input  logic [            LANE_W-1:0] link_data_i,
    input  logic                          link_valid_i,
    input  logic                          link_sof_i,
    input  logic                          marker_i,
    input  logic [             XID_W-1:0] marker_xid_i,
    input  logic [       RX_OFFSET_W-1:0] rx_offset_i,
    input  logic [         NUM_LANES-1:0] lane_enable_i,
    input  logic [                   7:0] lock_good_i,
    input  logic [                   7:0] lock_bad_i,
    input  logic                          bank_tag_i,
    output logic                          locked_o,
    output logic                          locked_evt_o,
    output logic                          slot_start_o,
    output logic [             XID_W-1:0] slot_xid_o,
    output logic                          marker_error_o,
    output logic [             XID_W-1:0] rd_xid_o,
    output logic                          rd_bank_o,
    output logic                          rd_marker_o,
    output logic                          t0_o,
    output logic [             XID_W-1:0] t0_xid_o,
    output logic [NUM_LANE_ERR_KINDS-1:0] lane_error_o,
    output logic                          lane_unlocked_o,
    output logic                          lane_lock_lost_o,
    output logic                          lane_locked_o,
    output logic [         PAYLOAD_W-1:0] rd_payload_o
);

  localparam int unsigned PTR_W = 4;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  logic window_run;
  logic [PHASE_W-1:0] window_phase;
  logic [XID_W-1:0] window_xid;
  logic [PTR_W-1:0] window_base;
  logic rd_active;
  logic [WORD_IDX_W-1:0] rd_word;
  logic [PTR_W-1:0] rd_base;
  /* verilator lint_off UNUSEDSIGNAL */
  // The slice has one lane, so it takes the first read enable only.
  logic [NUM_LANES-1:0] rd_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic judge;
  logic wr_en;
  logic [PTR_W-1:0] wr_base;
  logic [WORD_IDX_W-1:0] wr_word;
  logic [PAYLOAD_W-1:0] wr_payload;

  ashl_rx_seq #(
      .PTR_W(PTR_W)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_ni),
      .marker_i      (marker_i),
      .marker_xid_i  (marker_xid_i),
      .rx_offset_i   (rx_offset_i),
      .lane_enable_i (lane_enable_i),
      .bank_tag_i    (bank_tag_i),
      .locked_o      (locked_o),
      .locked_event_o(locked_evt_o),
      .slot_start_o  (slot_start_o),
      .slot_xid_o    (slot_xid_o),
      .marker_error_o(marker_error_o),
      .window_run_o  (window_run),
      .window_phase_o(window_phase),
      .window_xid_o  (window_xid),
      .window_base_o (window_base),
      .rd_active_o   (rd_active),
      .rd_word_o     (rd_word),
      .rd_base_o     (rd_base),
      .rd_xid_o      (rd_xid_o),
      .rd_bank_o     (rd_bank_o),
      .rd_enable_o   (rd_enable),
      .rd_marker_o   (rd_marker_o),
      .t0_o          (t0_o),
      .t0_xid_o      (t0_xid_o)
  );

  assign judge = rd_active && rd_word == LAST_WORD;

  ashl_rx_lane #(
      .PTR_W(PTR_W)
  ) u_lane (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_ni),
      .link_data_i   (link_data_i),
      .link_valid_i  (link_valid_i),
      .link_sof_i    (link_sof_i),
      .window_run_i  (window_run),
      .window_phase_i(window_phase),
      .window_xid_i  (window_xid),
      .window_base_i (window_base),
      .judge_i       (judge),
      .judge_half_i  (rd_xid_o[0]),
      .enable_i      (rd_enable[0]),
      .lock_good_i   (lock_good_i),
      .lock_bad_i    (lock_bad_i),
      .wr_en_o       (wr_en),
      .wr_base_o     (wr_base),
      .wr_word_o     (wr_word),
      .wr_payload_o  (wr_payload),
      .error_o       (lane_error_o),
      .unlocked_o    (lane_unlocked_o),
      .lock_lost_o   (lane_lock_lost_o),
      .locked_o      (lane_locked_o)
  );

  ashl_rx_ebuf #(
      .PTR_W(PTR_W)
  ) u_ebuf (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_ni),
      .wr_en_i     (wr_en),
      .wr_base_i   (wr_base),
      .wr_word_i   (wr_word),
      .wr_payload_i(wr_payload),
      .rd_en_i     (rd_active),
      .rd_base_i   (rd_base),
      .rd_word_i   (rd_word),
      .rd_payload_o(rd_payload_o)
  );

endmodule
