// Slot starts and bank tags from the sequencer and the model store
interface ashl_bank_if;
  import ashl_pkg::*;

  logic             seq_locked;
  logic             slot_start;
  logic [XID_W-1:0] slot_xid;
  logic             tag;
  logic             active;

  modport seq(output seq_locked, slot_start, slot_xid, input tag, active);
  modport store(input seq_locked, slot_start, slot_xid, output tag, active);
  modport mon(input seq_locked, slot_start, slot_xid, tag, active);
endinterface
