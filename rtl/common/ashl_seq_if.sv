// Release timing from the sequencer: T0 of every slot's crossing
interface ashl_seq_if;
  import ashl_pkg::*;

  logic             t0;
  logic [XID_W-1:0] xid;

  modport src(output t0, xid);
  modport snk(input t0, xid);
  modport mon(input t0, xid);
endinterface
