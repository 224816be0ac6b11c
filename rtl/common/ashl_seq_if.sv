// T0 and slot timing from the sequencer
interface ashl_seq_if;
  import ashl_pkg::*;

  logic             t0;
  logic [XID_W-1:0] xid;
  logic             locked;
  logic             slot_start;
  logic [XID_W-1:0] slot_xid;

  modport src(output t0, xid, locked, slot_start, slot_xid);
  modport snk(input t0, xid);
  modport mon(input t0, xid, locked, slot_start, slot_xid);
endinterface
