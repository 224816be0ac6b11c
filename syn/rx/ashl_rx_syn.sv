// Flat-port shell around ashl_rx for synthesis
module ashl_rx_syn
  import ashl_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                dp_rst_ni,
    input  logic          [NUM_LANES*LANE_W-1:0]                link_data_i,
    input  logic          [       NUM_LANES-1:0]                link_valid_i,
    input  logic          [       NUM_LANES-1:0]                link_sof_i,
    input  logic                                                marker_i,
    input  logic          [           XID_W-1:0]                marker_xid_i,
    input  rx_cfg_t                                             cfg_i,
    output logic          [       NUM_LANES-1:0]                lane_crc_o,
    output logic          [       NUM_LANES-1:0]                lane_length_o,
    output logic          [       NUM_LANES-1:0]                lane_timing_o,
    output logic          [       NUM_LANES-1:0]                lane_xid_o,
    output logic                                                marker_error_o,
    output logic                                                lock_lost_o,
    output logic                                                seq_locked_evt_o,
    output logic                                                seq_locked_o,
    output logic          [       NUM_LANES-1:0]                lane_locked_o,
    output logic                                                bank_seq_locked_o,
    output logic                                                bank_slot_start_o,
    output logic          [           XID_W-1:0]                bank_slot_xid_o,
    input  logic                                                bank_tag_i,
    input  logic                                                bank_active_i,
    output logic                                                seq_t0_o,
    output logic          [           XID_W-1:0]                seq_xid_o,
    output logic                                                beat_valid_o,
    output logic                                                beat_sof_o,
    output logic                                                beat_eof_o,
    output logic          [      WORD_IDX_W-1:0]                beat_word_o,
    output crossing_ctx_t                                       beat_ctx_o,
    output logic          [       NUM_LANES-1:0][PAYLOAD_W-1:0] beat_payload_o
);

  ashl_rx_event_if event_bus ();
  ashl_bank_if bank_bus ();
  ashl_seq_if seq_bus ();
  ashl_link_if beat_bus ();

  assign lane_crc_o = event_bus.lane_crc;
  assign lane_length_o = event_bus.lane_length;
  assign lane_timing_o = event_bus.lane_timing;
  assign lane_xid_o = event_bus.lane_xid;
  assign marker_error_o = event_bus.marker_error;
  assign lock_lost_o = event_bus.lock_lost;
  assign seq_locked_evt_o = event_bus.seq_locked_event;
  assign seq_locked_o = event_bus.seq_locked;
  assign lane_locked_o = event_bus.lane_locked;

  assign bank_seq_locked_o = bank_bus.seq_locked;
  assign bank_slot_start_o = bank_bus.slot_start;
  assign bank_slot_xid_o = bank_bus.slot_xid;
  assign bank_bus.tag = bank_tag_i;
  assign bank_bus.active = bank_active_i;

  assign seq_t0_o = seq_bus.t0;
  assign seq_xid_o = seq_bus.xid;

  assign beat_valid_o = beat_bus.valid;
  assign beat_sof_o = beat_bus.sof;
  assign beat_eof_o = beat_bus.eof;
  assign beat_word_o = beat_bus.word;
  assign beat_ctx_o = beat_bus.ctx;
  assign beat_payload_o = beat_bus.payload;

  ashl_rx u_rx (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_ni),
      .link_data_i (link_data_i),
      .link_valid_i(link_valid_i),
      .link_sof_i  (link_sof_i),
      .marker_i    (marker_i),
      .marker_xid_i(marker_xid_i),
      .cfg_i       (cfg_i),
      .events      (event_bus),
      .bank        (bank_bus),
      .seq         (seq_bus),
      .beats       (beat_bus)
  );

endmodule
