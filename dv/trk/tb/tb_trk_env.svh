// Environment of the track trigger testbench

class tb_trk_env extends tb_run #(virtual tb_trk_if);
  virtual tb_trk_if vif;
  tb_trk_case cs;
  tb_trk_driver driver;
  tb_trk_sink sink;
  tb_trk_host host;
  tb_trk_timed timed;
  tb_trk_irq irq;
  tb_trk_inject inject;

  function new(virtual tb_trk_if vif, string dir);
    this.vif = vif;
    cs = new(dir);
    driver = new(vif, cs);
    sink = new(vif, cs);
    host = new(vif);
    timed = new(vif, cs);
    irq = new(vif, cs);
    inject = new(dir);
    driver.idle();
  endfunction

  virtual function bit load();
    if (!cs.load() || !inject.load(cs)) return 0;
    report_info($sformatf(
                "case %s: R %0d L %0d, %0d traffic cycles, %0d frames expected, %0d setup and %0d final operations",
                case_name,
                cs.rx_offset,
                cs.latency,
                cs.cycles,
                cs.expects.size(),
                cs.setup_ops.size(),
                cs.final_ops.size()
                ));
    if (cs.timed_ops.size() > 0)
      report_info($sformatf("%0d timed accesses, the last answered in traffic cycle %0d",
                            cs.timed_ops.size(), cs.timed_ops[$].respond));
    return 1;
  endfunction

  virtual task run();
    longint final_start;

    fork
      sink.run();
    join_none
    host.reset();
    fork
      watch_responses();
    join_none
    host.run(cs.setup_ops);
    host.wait_done();

    sink.start = now_cycle;
    final_start = now_cycle + cs.final_cycle();
    report_info($sformatf("traffic cycle 0, final operations from traffic cycle %0d",
                          cs.final_cycle()));
    fork
      driver.play();
      timed.play(sink.start);
      irq.run(sink.start);
      driver.hold_resets(sink.start);
    join_none
    while (now_cycle < final_start) @(negedge vif.clk_i);
    if (!timed.done) begin
      report_error("timed accesses still running when the final operations are due");
      while (!timed.done) @(negedge vif.clk_i);
    end

    host.run(cs.final_ops);
  endtask

  // A response is sampled just after the hosts have opened or closed their accesses of the
  // cycle, so one that outlives its handshake or appears after a cut access shows here.
  local task watch_responses();
    bit reported = 0;
    forever begin
      @(negedge vif.clk_i);
      #(SETTLE_PS + 1);
      if ((vif.s_axi_bvalid || vif.s_axi_rvalid) && !host.open && !timed.open) begin
        if (!reported)
          report_error($sformatf("%s asserted in cycle %0d (traffic cycle %0d) with no access open",
                                 vif.s_axi_bvalid ? "s_axi_bvalid" : "s_axi_rvalid", now_cycle,
                                 sink.start < 0 ? -1 : now_cycle - sink.start));
        reported = 1;
      end else reported = 0;
    end
  endtask

  virtual function longint cycle_bound();
    return cs.cycle_bound();
  endfunction

  virtual function void finish();
    if (sink.start >= 0 && !driver.done)
      report_error($sformatf("run ended after %0d of %0d traffic lines", now_cycle - sink.start,
                             cs.cycles));
    if (sink.start >= 0 && !timed.done)
      report_error("run ended before every timed access was answered");
    sink.final_checks();
    irq.final_checks(sink.start);
    inject.final_checks();
    finish_case();
  endfunction
endclass
