// Link receiver netlist behind the RTL ports, for gate-level simulation only
module ashl_rx
  import ashl_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       dp_rst_ni,
    input logic                [NUM_LANES*LANE_W-1:0] link_data_i,
    input logic                [       NUM_LANES-1:0] link_valid_i,
    input logic                [       NUM_LANES-1:0] link_sof_i,
    input logic                                       marker_i,
    input logic                [           XID_W-1:0] marker_xid_i,
    input rx_cfg_t                                    cfg_i,
          ashl_rx_event_if.src                        events,
          ashl_bank_if.seq                            bank,
          ashl_seq_if.src                             seq,
          ashl_link_if.src                            beats
);

  ashl_rx_netlist u_netlist (
      .clk_i                    (clk_i),
      .dp_rst_ni                (dp_rst_ni),
      .link_data_i              (link_data_i),
      .link_valid_i             (link_valid_i),
      .link_sof_i               (link_sof_i),
      .marker_i                 (marker_i),
      .marker_xid_i             (marker_xid_i),
      .cfg_i                    (cfg_i),
      .\events.lane_crc         (events.lane_crc),
      .\events.lane_length      (events.lane_length),
      .\events.lane_timing      (events.lane_timing),
      .\events.lane_xid         (events.lane_xid),
      .\events.marker_error     (events.marker_error),
      .\events.lock_lost        (events.lock_lost),
      .\events.seq_locked_event (events.seq_locked_event),
      .\events.seq_locked       (events.seq_locked),
      .\events.lane_locked      (events.lane_locked),
      .\bank.seq_locked         (bank.seq_locked),
      .\bank.slot_start         (bank.slot_start),
      .\bank.slot_xid           (bank.slot_xid),
      .\bank.tag                (bank.tag),
      .\bank.active             (bank.active),
      .\seq.t0                  (seq.t0),
      .\seq.xid                 (seq.xid),
      .\seq.locked              (seq.locked),
      .\seq.slot_start          (seq.slot_start),
      .\seq.slot_xid            (seq.slot_xid),
      .\beats.valid             (beats.valid),
      .\beats.sof               (beats.sof),
      .\beats.eof               (beats.eof),
      .\beats.word              (beats.word),
      .\beats.ctx               (beats.ctx),
      .\beats.payload           (beats.payload)
  );

endmodule
