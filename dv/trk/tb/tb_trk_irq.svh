// irq_o against irq.txt in every traffic cycle up to irq_until

class tb_trk_irq;
  virtual tb_trk_if vif;
  tb_trk_case cs;

  int next;
  longint checked;
  longint wrong;
  longint high_cycles;
  bit in_error;

  function new(virtual tb_trk_if vif, tb_trk_case cs);
    this.vif = vif;
    this.cs  = cs;
  endfunction

  local function void check(longint cycle);
    tb_trk_irq_change change;
    while (next + 1 < cs.irq_changes.size() && cs.irq_changes[next+1].cycle <= cycle) next++;
    change = cs.irq_changes[next];
    checked++;
    if (change.level) high_cycles++;
    if (vif.irq_o === change.level) begin
      in_error = 0;
      return;
    end
    wrong++;
    if (in_error) return;
    in_error = 1;
    report_error($sformatf(
                 "traffic cycle %0d: irq_o %b, expected %0d (irq.txt:%0d, IRQ_STATUS %04h, IRQ_ENABLE %04h)",
                 cycle,
                 vif.irq_o,
                 change.level,
                 change.line_number,
                 change.status,
                 change.enable
                 ));
  endfunction

  // Starts at the falling edge of traffic cycle 0, which is absolute cycle start
  task run(longint start);
    forever begin
      longint cycle = now_cycle - start;
      #(SETTLE_PS);
      if (cycle >= cs.irq_until) break;
      check(cycle);
      @(negedge vif.clk_i);
    end
  endtask

  function void final_checks(longint start);
    if (start >= 0 && checked < cs.irq_until)
      report_error($sformatf("irq: %0d of %0d traffic cycles checked", checked, cs.irq_until));
    $display("irq: %0d traffic cycles checked, %0d high, %0d wrong", checked, high_cycles, wrong);
  endfunction
endclass
