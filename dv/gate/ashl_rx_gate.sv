// Link receiver netlist behind the RTL ports, for gate-level simulation only
module ashl_rx
  import ashl_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   dp_rst_ni,
    input logic            [NUM_LANES*LANE_W-1:0] link_data_i,
    input logic            [       NUM_LANES-1:0] link_valid_i,
    input logic            [       NUM_LANES-1:0] link_sof_i,
    input logic                                   marker_i,
    input logic            [           XID_W-1:0] marker_xid_i,
          ashl_csr_if.rx                          csr,
          ashl_bank_if.seq                        bank,
          ashl_seq_if.src                         seq,
          ashl_obj_if.src                         obj
);

  ashl_rx_netlist u_netlist (
      .clk_i                 (clk_i),
      .dp_rst_ni             (dp_rst_ni),
      .link_data_i           (link_data_i),
      .link_valid_i          (link_valid_i),
      .link_sof_i            (link_sof_i),
      .marker_i              (marker_i),
      .marker_xid_i          (marker_xid_i),
      .\csr.cfg              (csr.cfg),
      .\csr.lane_crc         (csr.lane_crc),
      .\csr.lane_length      (csr.lane_length),
      .\csr.lane_timing      (csr.lane_timing),
      .\csr.lane_xid         (csr.lane_xid),
      .\csr.marker_error     (csr.marker_error),
      .\csr.lock_lost        (csr.lock_lost),
      .\csr.seq_locked_event (csr.seq_locked_event),
      .\csr.seq_locked       (csr.seq_locked),
      .\csr.lane_locked      (csr.lane_locked),
      .\bank.seq_locked      (bank.seq_locked),
      .\bank.slot_start      (bank.slot_start),
      .\bank.slot_xid        (bank.slot_xid),
      .\bank.tag             (bank.tag),
      .\bank.active          (bank.active),
      .\seq.t0               (seq.t0),
      .\seq.xid              (seq.xid),
      .\seq.locked           (seq.locked),
      .\seq.slot_start       (seq.slot_start),
      .\seq.slot_xid         (seq.slot_xid),
      .\obj.valid            (obj.valid),
      .\obj.sof              (obj.sof),
      .\obj.eof              (obj.eof),
      .\obj.word             (obj.word),
      .\obj.ctx              (obj.ctx),
      .\obj.obj              (obj.obj)
  );

endmodule
