// AXI host of one chip in a pair

class tb_casc_sync;
  int expected;
  int arrived;
  tb_case cases[$];
endclass

class tb_casc_host extends tb_axi_host;
  tb_casc_sync sync;

  function new(virtual tb_bdt_if vif, tb_case cs, tb_cover coverage, tb_trigger_sink sink,
               std::mailbox#(longint) reset_events, tb_casc_sync sync);
    super.new(vif, cs, coverage, sink, reset_events);
    this.sync = sync;
  endfunction

  // Both chips take the same M_0 once both have set up
  virtual task setup_end();
    sync.arrived++;
    if (sync.arrived == sync.expected) begin
      longint m0 = now_cycle + 16 + $urandom_range(SLOT_CYCLES - 1, 0);
      foreach (sync.cases[i]) sync.cases[i].m0 = m0;
    end
    while (cs.m0 < 0) @(negedge vif.clk_i);
  endtask
endclass
