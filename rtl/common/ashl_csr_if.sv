// Configuration from the register block and events back to it
interface ashl_csr_if;
  import ashl_pkg::*;

  // Register block outputs
  cfg_t                      cfg;
  trig_cfg_t [ NUM_TRIG-1:0] menu;
  logic                      menu_commit;
  logic                      soft_reset;

  // Link receiver events
  logic      [NUM_LANES-1:0] lane_crc;
  logic      [NUM_LANES-1:0] lane_length;
  logic      [NUM_LANES-1:0] lane_timing;
  logic      [NUM_LANES-1:0] lane_xid;
  logic                      marker_error;
  logic                      lock_lost;
  logic                      seq_locked_event;
  logic                      seq_locked;
  logic      [NUM_LANES-1:0] lane_locked;

  // Decision unit status
  logic                      menu_pending;
  logic      [    XID_W-1:0] menu_first_xid;

  // Latency controller events
  logic                      link_flagged;
  logic                      model_sbe;
  logic                      model_dbe;
  logic                      missing;
  logic                      xform_flagged;
  logic                      cascade_error;

  // Monitor events
  logic                      rate_done;
  logic                      spy_frozen;
  logic                      pb_done;

  modport regs(
      output cfg, menu, menu_commit, soft_reset,
      input lane_crc, lane_length, lane_timing, lane_xid, marker_error, lock_lost,
      input seq_locked_event, seq_locked, lane_locked, menu_pending, menu_first_xid,
      input rate_done, spy_frozen, pb_done,
      input link_flagged, model_sbe, model_dbe, missing, xform_flagged, cascade_error
  );
  modport dec(input cfg, menu, menu_commit, output menu_pending, menu_first_xid);
  modport lat(
      input cfg,
      output link_flagged, model_sbe, model_dbe, missing, xform_flagged, cascade_error
  );
  modport unit(input cfg, soft_reset);
  modport monitor(input cfg, output rate_done, spy_frozen, pb_done);
  modport mon(
      input cfg, menu, menu_commit, soft_reset,
      input lane_crc, lane_length, lane_timing, lane_xid, marker_error, lock_lost,
      input seq_locked_event, seq_locked, lane_locked, menu_pending, menu_first_xid,
      input rate_done, spy_frozen, pb_done,
      input link_flagged, model_sbe, model_dbe, missing, xform_flagged, cascade_error
  );
endinterface
