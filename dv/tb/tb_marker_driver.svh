// Crossing marker and veto inputs

class tb_marker_driver;
  virtual tb_bdt_if vif;
  tb_case cs;
  tb_cover coverage;

  function new(virtual tb_bdt_if vif, tb_case cs, tb_cover coverage);
    this.vif = vif;
    this.cs = cs;
    this.coverage = coverage;
  endfunction

  task run();
    // Veto is sampled in cycle T0 + L_MIN - 3 of each crossing
    int veto_offset = cs.rx_offset + FRAME_WORDS - 1 + L_MIN - VETO_BEFORE_LMIN;

    forever begin
      longint relative;
      tb_slot record;
      int slot;
      longint phase;
      logic marker = 0;
      logic [XID_W-1:0] marker_xid = XID_W'($urandom);
      logic [NUM_VETO-1:0] veto = NUM_VETO'($urandom);

      if (cs.m0 >= 0) begin
        relative = now_cycle - cs.m0;

        slot = cs.slot_at(relative, phase);
        if (slot >= 0 && phase < SLOT_CYCLES) begin
          record = cs.slots[slot];
          if (phase == 0) coverage.sample_marker(record.marker_kind);
          case (record.marker_kind)
            MARKER_NORMAL, MARKER_WRONG_ID: marker = phase == 0;
            MARKER_MISTIMED: marker = phase == MISTIMED_PHASE;
            default: marker = 0;
          endcase
          if (marker) marker_xid = record.marker_xid;
        end

        relative -= veto_offset;
        slot = cs.slot_at(relative, phase);
        if (slot >= 0 && phase == 0) veto = cs.slots[slot].veto;
      end

      vif.marker_i = marker;
      vif.marker_xid_i = marker_xid;
      vif.veto_i = veto;
      @(negedge vif.clk_i);
    end
  endtask
endclass
