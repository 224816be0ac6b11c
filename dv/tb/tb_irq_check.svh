// Interrupt output against the model's IRQ_STATUS and IRQ_ENABLE, every cycle

class tb_irq_check;
  virtual tb_bdt_if vif;
  tb_case cs;
  tb_cover coverage;

  int next;
  logic [AXI_DATA_W-1:0] status;
  logic [AXI_DATA_W-1:0] enable;
  longint checked;
  longint wrong;
  int high_cycles;
  bit in_error;

  function new(virtual tb_bdt_if vif, tb_case cs);
    this.vif = vif;
    this.cs  = cs;
  endfunction

  // Cycle of a change, or -1 while its anchor is still ahead
  local function longint change_cycle(tb_irq_change change);
    tb_axi_op op;
    longint   anchor;
    case (change.anchor)
      ANCHOR_ACCEPT: begin
        op = cs.op_at_line[change.op_line];
        anchor = op.accepted;
      end
      ANCHOR_RESPONSE: begin
        op = cs.op_at_line[change.op_line];
        anchor = op.responded;
      end
      default: anchor = cs.m0;
    endcase
    return (anchor < 0) ? -1 : anchor + change.cycle;
  endfunction

  local function string where(longint cycle);
    return (cs.m0 < 0) ? $sformatf("cycle %0d", cycle) :
        $sformatf("cycle %0d (M_0 + %0d)", cycle, cycle - cs.m0);
  endfunction

  local function void apply_changes();
    while (next < cs.irq_changes.size()) begin
      tb_irq_change change = cs.irq_changes[next];
      longint cycle = change_cycle(change);
      if (cycle < 0 || cycle > now_cycle) break;
      if (cycle < now_cycle)
        report_error($sformatf(
                     "irq.txt:%0d: change due in %s was found only in %s, out of model order",
                     change.line_number,
                     where(
                         cycle
                     ),
                     where(
                         now_cycle
                     )
                     ));
      if (coverage != null) coverage.sample_irq(status, change.status);
      status = change.status;
      enable = change.enable;
      next++;
    end
  endfunction

  local function void check();
    bit expected = |(status & enable);
    checked++;
    if (expected) high_cycles++;
    if (vif.irq_o === expected) begin
      in_error = 0;
      return;
    end
    wrong++;
    if (in_error) return;
    in_error = 1;
    report_error($sformatf(
                 "irq_o %b in %s, expected %0d (IRQ_STATUS %04h, IRQ_ENABLE %04h)",
                 vif.irq_o,
                 where(
                     now_cycle
                 ),
                 expected,
                 status,
                 enable
                 ));
  endfunction

  // Checked from the first cycle after the initial reset edge, which clears both registers.
  // We sample just after the host, so an anchor it records in this cycle is already there.
  task run();
    status = '0;
    enable = '0;
    forever begin
      @(negedge vif.clk_i);
      #(SETTLE_PS + 1);
      if (now_cycle < 1) continue;
      apply_changes();
      check();
    end
  endtask

  function void final_checks();
    $display("irq: %0d cycles checked, %0d high, %0d of %0d changes applied, %0d cycles wrong",
             checked, high_cycles, next, cs.irq_changes.size(), wrong);
    if (next != cs.irq_changes.size())
      report_error($sformatf(
                   "irq: %0d of %0d interrupt changes never reached",
                   cs.irq_changes.size() - next,
                   cs.irq_changes.size()
                   ));
  endfunction
endclass
