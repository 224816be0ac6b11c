// Environment of the standalone testbench, on a base that both testbenches share

typedef tb_run#(virtual tb_bdt_if) tb_env_base;

class tb_env extends tb_env_base;
  virtual tb_bdt_if vif;
  tb_case cs;
  tb_cover coverage;
  tb_link_source link;
  tb_marker_driver marker;
  tb_trigger_sink sink;
  tb_axi_host host;
  tb_irq_check irq;
  std::mailbox #(longint) reset_events;

  function new(virtual tb_bdt_if vif, string dir);
    this.vif = vif;
    cs = new(dir);
    coverage = new();
    reset_events = new();
  endfunction

  virtual function bit load();
    if (!cs.load()) return 0;
    link = new(vif, cs, coverage);
    link.build();
    marker = new(vif, cs, coverage);
    sink   = new(vif, cs, link, reset_events);
    host   = new(vif, cs, coverage, sink, reset_events);
    irq    = new(vif, cs);
    sink.coverage = coverage;
    irq.coverage = coverage;
    report_info($sformatf(
                "case %s: R %0d L %0d, %0d slots, %0d operations, %0d decisions expected",
                case_name,
                cs.rx_offset,
                cs.latency,
                cs.num_slots,
                cs.ops.size(),
                cs.expects.size()
                ));
    return 1;
  endfunction

  virtual task run();
    fork
      link.run();
      marker.run();
      sink.run();
      irq.run();
      coverage.watch(vif);
    join_none
    host.run();
  endtask

  virtual function longint cycle_bound();
    return cs.cycle_bound();
  endfunction

  virtual function void finish();
    sink.final_checks();
    irq.final_checks();
    coverage.summary();
    finish_case();
  endfunction
endclass
