// Lane and sequencer events of a link receiver
interface ashl_rx_event_if;
  import ashl_pkg::*;

  logic [NUM_LANES-1:0] lane_crc;
  logic [NUM_LANES-1:0] lane_length;
  logic [NUM_LANES-1:0] lane_timing;
  logic [NUM_LANES-1:0] lane_xid;
  logic                 marker_error;
  logic                 lock_lost;
  logic                 seq_locked_event;
  logic                 seq_locked;
  logic [NUM_LANES-1:0] lane_locked;

  modport src(
      output lane_crc, lane_length, lane_timing, lane_xid, marker_error, lock_lost,
      output seq_locked_event, seq_locked, lane_locked
  );
  modport snk(
      input lane_crc, lane_length, lane_timing, lane_xid, marker_error, lock_lost,
      input seq_locked_event, seq_locked, lane_locked
  );
  modport mon(
      input lane_crc, lane_length, lane_timing, lane_xid, marker_error, lock_lost,
      input seq_locked_event, seq_locked, lane_locked
  );
endinterface
