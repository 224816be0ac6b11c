// Flat-port shell around ashl_rx for synthesis
module ashl_rx_syn
  import ashl_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 dp_rst_ni,
    input  logic          [NUM_LANES*LANE_W-1:0] link_data_i,
    input  logic          [       NUM_LANES-1:0] link_valid_i,
    input  logic          [       NUM_LANES-1:0] link_sof_i,
    input  logic                                 marker_i,
    input  logic          [           XID_W-1:0] marker_xid_i,
    input  cfg_t                                 cfg_i,
    output logic          [       NUM_LANES-1:0] lane_crc_o,
    output logic          [       NUM_LANES-1:0] lane_length_o,
    output logic          [       NUM_LANES-1:0] lane_timing_o,
    output logic          [       NUM_LANES-1:0] lane_xid_o,
    output logic                                 marker_error_o,
    output logic                                 lock_lost_o,
    output logic                                 seq_locked_evt_o,
    output logic                                 seq_locked_o,
    output logic          [       NUM_LANES-1:0] lane_locked_o,
    output logic                                 bank_seq_locked_o,
    output logic                                 bank_slot_start_o,
    output logic          [           XID_W-1:0] bank_slot_xid_o,
    input  logic                                 bank_tag_i,
    input  logic                                 bank_active_i,
    output logic                                 seq_t0_o,
    output logic          [           XID_W-1:0] seq_xid_o,
    output logic                                 obj_valid_o,
    output logic                                 obj_sof_o,
    output logic                                 obj_eof_o,
    output logic          [      WORD_IDX_W-1:0] obj_word_o,
    output crossing_ctx_t                        obj_ctx_o,
    output obj_t          [       NUM_LANES-1:0] obj_obj_o
);

  ashl_csr_if csr_bus ();
  ashl_bank_if bank_bus ();
  ashl_seq_if seq_bus ();
  ashl_obj_if obj_bus ();

  assign csr_bus.cfg = cfg_i;
  assign lane_crc_o = csr_bus.lane_crc;
  assign lane_length_o = csr_bus.lane_length;
  assign lane_timing_o = csr_bus.lane_timing;
  assign lane_xid_o = csr_bus.lane_xid;
  assign marker_error_o = csr_bus.marker_error;
  assign lock_lost_o = csr_bus.lock_lost;
  assign seq_locked_evt_o = csr_bus.seq_locked_event;
  assign seq_locked_o = csr_bus.seq_locked;
  assign lane_locked_o = csr_bus.lane_locked;

  assign bank_seq_locked_o = bank_bus.seq_locked;
  assign bank_slot_start_o = bank_bus.slot_start;
  assign bank_slot_xid_o = bank_bus.slot_xid;
  assign bank_bus.tag = bank_tag_i;
  assign bank_bus.active = bank_active_i;

  assign seq_t0_o = seq_bus.t0;
  assign seq_xid_o = seq_bus.xid;

  assign obj_valid_o = obj_bus.valid;
  assign obj_sof_o = obj_bus.sof;
  assign obj_eof_o = obj_bus.eof;
  assign obj_word_o = obj_bus.word;
  assign obj_ctx_o = obj_bus.ctx;
  assign obj_obj_o = obj_bus.obj;

  ashl_rx u_rx (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_ni),
      .link_data_i (link_data_i),
      .link_valid_i(link_valid_i),
      .link_sof_i  (link_sof_i),
      .marker_i    (marker_i),
      .marker_xid_i(marker_xid_i),
      .csr         (csr_bus),
      .bank        (bank_bus),
      .seq         (seq_bus),
      .obj         (obj_bus)
  );

endmodule
