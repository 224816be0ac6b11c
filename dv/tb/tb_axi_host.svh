// AXI4-Lite host running axi.txt in order, with random backpressure on the response channels

class tb_axi_host extends tb_axi_port #(virtual tb_bdt_if);
  tb_case cs;
  tb_cover coverage;
  tb_trigger_sink sink;
  std::mailbox #(longint) reset_events;

  // The next operation follows the response at once
  bit prompt_next;

  // CTRL.SOFT_RESET and PB_CFG.COUNT as written, for coverage
  bit soft_reset = 1;
  int playback_count;
  tb_reset_note held_reset;

  // First cycle with rst_ni high after the latest hardware reset
  longint reset_rise = -1;

  // From presentation to the falling edge after the response is taken
  bit write_open;
  bit read_open;

  // Accesses cut by the latest hardware reset, which may show their response in its first cycle
  longint reset_fall = -1;
  bit write_cut;
  bit read_cut;

  function new(virtual tb_bdt_if vif, tb_case cs, tb_cover coverage, tb_trigger_sink sink,
               std::mailbox#(longint) reset_events);
    super.new(vif);
    this.cs = cs;
    this.coverage = coverage;
    this.sink = sink;
    this.reset_events = reset_events;
  endfunction

  virtual function string where(tb_bus_op op);
    return $sformatf("%s/axi.txt:%0d '%s'", cs.dir, op.line_number, op.text);
  endfunction

  // rst_ni low from this cycle for the given number of cycles
  local task hard_reset(int cycles);
    reset_events.put(now_cycle);
    reset_fall = now_cycle;
    write_cut  = write_open;
    read_cut   = read_open;
    write_open = 0;
    read_open  = 0;
    hold_reset(cycles);
  endtask

  // Sampled just after the host has opened or closed its accesses of the cycle, so a response
  // that outlives its handshake or shows up after a reset is caught even with the bus idle.
  local task watch_responses();
    bit reported = 0;
    forever begin
      bit stray_write;
      bit stray_read;
      @(negedge vif.clk_i);
      #(SETTLE_PS + 1);
      stray_write = vif.s_axi_bvalid && !write_open && !(write_cut && now_cycle == reset_fall);
      stray_read  = vif.s_axi_rvalid && !read_open && !(read_cut && now_cycle == reset_fall);
      if ((stray_write || stray_read) && !reported)
        report_error($sformatf("%s asserted in cycle %0d with no access open",
                               stray_write ? "s_axi_bvalid" : "s_axi_rvalid", now_cycle));
      reported = stray_write || stray_read;
    end
  endtask

  // The ready signals are low in the first cycle after rst_ni rises, so an access presented then
  // must be accepted in the next cycle
  local function void check_after_reset(tb_axi_op op);
    string message;
    if (op.presented != reset_rise) return;
    message = $sformatf("%s: presented in the first cycle after rst_ni rose (%0d), accepted in %0d",
                        where(op), op.presented, op.accepted);
    if (op.accepted == op.presented + 1) report_info(message);
    else report_error(message);
  endfunction

  local task do_write(tb_axi_op op);
    int delay = prompt_next ? 0 : $urandom_range(3, 0);
    longint effect_cycle;
    bit taken;
    bit okay;

    write_open = 1;
    write(op, delay, taken, effect_cycle);
    check_after_reset(op);
    if (taken && vif.s_axi_bresp != RESP_OKAY)
      coverage.sample_refusal(1, op.addr, op.data, soft_reset);
    okay = taken && vif.s_axi_bresp == RESP_OKAY;
    end_access();
    write_open = 0;
    note_write(op, okay, effect_cycle);
  endtask

  // Events for coverage and throughput segments. A decision due in the
  // first reset cycle (A + 2) still leaves and closes the old segment.
  local function void note_write(tb_axi_op op, bit okay, longint effect_cycle);
    if (op.resp == RESP_OKAY && okay) begin
      if (op.addr == reg_addr("CTRL") && op.data[0]) begin
        coverage.sample_event(EVENT_SOFT_RESET);
        void'(reset_events.try_put(effect_cycle + 2));
      end
      if (op.addr == reg_addr("CTRL") && op.data[1]) begin
        coverage.sample_event(EVENT_RELOCK);
        void'(reset_events.try_put(effect_cycle + 2));
      end
      if (op.addr == reg_addr("SWAP_CTRL") && (op.data[30] || op.data[31]))
        coverage.sample_event(EVENT_SWAP);
      if (op.addr == reg_addr("SWAP_CTRL") && op.data[30] && !op.data[31])
        coverage.sample_arm(cs, op.accepted);
      if (op.addr == reg_addr("PB_CFG")) playback_count = int'(op.data[31:16]);
      if (op.addr == reg_addr("PB_CTRL") && op.data[30] && !op.data[31])
        coverage.sample_playback(playback_count);
      if (op.addr == reg_addr("CTRL")) note_ctrl(op);
    end
  endfunction

  // A reset set by a write accepted in A begins in A + 2. The first cycle after it is A + 3 for
  // RELOCK, and A + 2 of the write that clears SOFT_RESET.
  local function void note_ctrl(tb_axi_op op);
    if (op.data[1] && !soft_reset) begin
      coverage.note_reset(RESET_RELOCK, op.accepted + 2, op.accepted + 3);
    end else if (op.data[0] && !soft_reset) begin
      held_reset = new();
      held_reset.kind = RESET_SOFT;
      held_reset.first = op.accepted + 2;
      held_reset.after = -1;
      coverage.resets.push_back(held_reset);
      soft_reset = 1;
    end else if (!op.data[0] && soft_reset) begin
      if (held_reset != null) held_reset.after = op.accepted + 2;
      held_reset = null;
      soft_reset = 0;
    end
  endfunction

  // A write met by a hardware reset that begins a set number of cycles after the write is
  // accepted. The response may come before the reset or not at all, so it is taken and checked
  // only when it comes first.
  local task do_write_reset(tb_axi_op op, tb_axi_op reset);
    bit address_done = 0;
    bit data_done = 0;
    bit answered = 0;
    int delay = $urandom_range(3, 0);
    int cycles = 0;
    string outcome;

    vif.s_axi_awvalid = 1;
    vif.s_axi_awaddr  = op.addr;
    vif.s_axi_awprot  = '0;
    vif.s_axi_wvalid  = 1;
    vif.s_axi_wdata   = op.data;
    vif.s_axi_wstrb   = '1;
    vif.s_axi_bready  = 0;
    op.presented      = now_cycle;
    write_open        = 1;

    forever begin
      bit address_fire;
      bit data_fire;
      #(SETTLE_PS);
      address_fire = vif.s_axi_awvalid && vif.s_axi_awready;
      data_fire = vif.s_axi_wvalid && vif.s_axi_wready;
      if ((address_fire || address_done) && (data_fire || data_done) && op.accepted < 0)
        op.accepted = now_cycle;
      if (vif.s_axi_bvalid && op.responded < 0) op.responded = now_cycle;
      if (vif.s_axi_bvalid && !(address_done && data_done))
        report_error($sformatf("%s: bvalid before address and data were accepted", where(op)));
      if (vif.s_axi_bvalid && vif.s_axi_bready && !answered) begin
        answered = 1;
        if (vif.s_axi_bresp != op.resp)
          report_error($sformatf("%s: bresp %0d, expected %0d", where(op), vif.s_axi_bresp, op.resp
                       ));
      end
      if (++cycles > AXI_TIMEOUT) begin
        report_error($sformatf("%s: write not accepted within %0d cycles", where(op), AXI_TIMEOUT));
        break;
      end

      @(negedge vif.clk_i);
      if (address_fire) begin
        vif.s_axi_awvalid = 0;
        address_done = 1;
      end
      if (data_fire) begin
        vif.s_axi_wvalid = 0;
        data_done = 1;
      end
      if (answered) begin
        idle_bus();
        write_open = 0;
      end else if (address_done && data_done) begin
        if (delay == 0) vif.s_axi_bready = 1;
        else delay--;
      end
      if (op.accepted >= 0 && now_cycle >= op.accepted + reset.phase) break;
    end

    if (answered)
      outcome = $sformatf("response taken, presented in A + %0d", op.responded - op.accepted);
    else if (op.responded >= 0)
      outcome = $sformatf("response in A + %0d, not taken", op.responded - op.accepted);
    else outcome = "no response";
    report_info($sformatf(
                "%s: accepted in %0d, reset low from A + %0d, %s",
                where(
                    op
                ),
                op.accepted,
                now_cycle - op.accepted,
                outcome
                ));
    run_hard_reset(reset);
  endtask

  local task run_hard_reset(tb_axi_op op);
    coverage.sample_event(EVENT_HARD_RESET);
    op.presented = now_cycle;
    op.accepted  = now_cycle;
    hard_reset(op.cycles);
    reset_rise = now_cycle;
    coverage.note_reset(RESET_HARD, op.accepted, now_cycle);
    soft_reset = 1;
    held_reset = null;
    playback_count = 0;
  endtask

  // A read met by a hardware reset that begins a set number of cycles after the read is
  // accepted. As for a write, the response is taken and checked only when it comes first.
  local task do_read_reset(tb_axi_op op, tb_axi_op reset);
    bit address_done = 0;
    bit answered = 0;
    int delay = $urandom_range(3, 0);
    int cycles = 0;
    string outcome;

    vif.s_axi_arvalid = 1;
    vif.s_axi_araddr  = op.addr;
    vif.s_axi_arprot  = '0;
    vif.s_axi_rready  = 0;
    op.presented      = now_cycle;
    read_open         = 1;

    forever begin
      bit address_fire;
      #(SETTLE_PS);
      address_fire = vif.s_axi_arvalid && vif.s_axi_arready;
      if (address_fire && op.accepted < 0) op.accepted = now_cycle;
      if (vif.s_axi_rvalid && op.responded < 0) op.responded = now_cycle;
      if (vif.s_axi_rvalid && !address_done)
        report_error($sformatf("%s: rvalid before the address was accepted", where(op)));
      if (vif.s_axi_rvalid && vif.s_axi_rready && !answered) begin
        answered = 1;
        if (vif.s_axi_rresp != op.resp)
          report_error($sformatf("%s: rresp %0d, expected %0d", where(op), vif.s_axi_rresp, op.resp
                       ));
        else if ((vif.s_axi_rdata & op.mask) != (op.data & op.mask))
          report_error($sformatf(
                       "%s: read %08h, expected %08h under mask %08h",
                       where(
                           op
                       ),
                       vif.s_axi_rdata,
                       op.data,
                       op.mask
                       ));
      end
      if (++cycles > AXI_TIMEOUT) begin
        report_error($sformatf("%s: read not accepted within %0d cycles", where(op), AXI_TIMEOUT));
        break;
      end

      @(negedge vif.clk_i);
      if (address_fire) begin
        vif.s_axi_arvalid = 0;
        address_done = 1;
      end
      if (answered) begin
        idle_bus();
        read_open = 0;
      end else if (address_done) begin
        if (delay == 0) vif.s_axi_rready = 1;
        else delay--;
      end
      if (op.accepted >= 0 && now_cycle >= op.accepted + reset.phase) break;
    end

    if (answered)
      outcome = $sformatf("response taken, presented in A + %0d", op.responded - op.accepted);
    else if (op.responded >= 0)
      outcome = $sformatf("response in A + %0d, not taken", op.responded - op.accepted);
    else outcome = "no response";
    report_info($sformatf(
                "%s: accepted in %0d, reset low from A + %0d, %s",
                where(
                    op
                ),
                op.accepted,
                now_cycle - op.accepted,
                outcome
                ));
    run_hard_reset(reset);
  endtask

  local task do_read(tb_axi_op op);
    int delay = prompt_next ? 0 : $urandom_range(3, 0);
    bit answered;

    read_open = 1;
    read(op, delay, answered);
    check_after_reset(op);
    if (answered && vif.s_axi_rresp != RESP_OKAY)
      coverage.sample_refusal(0, op.addr, '0, soft_reset);
    end_access();
    read_open = 0;
  endtask

  // A write and a read presented in the same cycle, or the read the phase field's count of
  // cycles later, with both responses taken as they come
  local task do_write_read(tb_axi_op write, tb_axi_op read);
    bit address_done = 0;
    bit data_done = 0;
    bit read_done = 0;
    bit wrote = 0;
    bit answered = 0;
    bit okay = 0;
    int cycles = 0;

    vif.s_axi_awvalid = 1;
    vif.s_axi_awaddr  = write.addr;
    vif.s_axi_awprot  = '0;
    vif.s_axi_wvalid  = 1;
    vif.s_axi_wdata   = write.data;
    vif.s_axi_wstrb   = '1;
    vif.s_axi_bready  = 1;
    write.presented   = now_cycle;
    write_open        = 1;
    read_open         = 1;

    forever begin
      bit address_fire;
      bit data_fire;
      bit read_fire;

      if (read.presented < 0 && cycles == read.phase) begin
        vif.s_axi_arvalid = 1;
        vif.s_axi_araddr  = read.addr;
        vif.s_axi_arprot  = '0;
        vif.s_axi_rready  = 1;
        read.presented    = now_cycle;
      end

      #(SETTLE_PS);
      address_fire = vif.s_axi_awvalid && vif.s_axi_awready;
      data_fire = vif.s_axi_wvalid && vif.s_axi_wready;
      read_fire = vif.s_axi_arvalid && vif.s_axi_arready;
      if ((address_fire || address_done) && (data_fire || data_done) && write.accepted < 0)
        write.accepted = now_cycle;
      if (read_fire && read.accepted < 0) read.accepted = now_cycle;
      if (vif.s_axi_bvalid && write.responded < 0) write.responded = now_cycle;
      if (vif.s_axi_rvalid && read.responded < 0) read.responded = now_cycle;
      if (vif.s_axi_bvalid && !(address_done && data_done))
        report_error($sformatf("%s: bvalid before address and data were accepted", where(write)));
      if (vif.s_axi_rvalid && !read_done)
        report_error($sformatf("%s: rvalid before the address was accepted", where(read)));

      if (vif.s_axi_bvalid && vif.s_axi_bready) begin
        wrote = 1;
        okay  = vif.s_axi_bresp == RESP_OKAY;
        if (vif.s_axi_bresp != write.resp)
          report_error($sformatf(
                       "%s: bresp %0d, expected %0d", where(write), vif.s_axi_bresp, write.resp));
      end
      if (vif.s_axi_rvalid && vif.s_axi_rready) begin
        answered = 1;
        if (vif.s_axi_rresp != read.resp)
          report_error($sformatf(
                       "%s: rresp %0d, expected %0d", where(read), vif.s_axi_rresp, read.resp));
        else if ((vif.s_axi_rdata & read.mask) != (read.data & read.mask))
          report_error($sformatf(
                       "%s: read %08h, expected %08h under mask %08h",
                       where(
                           read
                       ),
                       vif.s_axi_rdata,
                       read.data,
                       read.mask
                       ));
      end
      if (wrote && answered) break;
      if (++cycles > AXI_TIMEOUT) begin
        report_error($sformatf(
                     "%s: no write and read responses within %0d cycles", where(write), AXI_TIMEOUT
                     ));
        break;
      end

      @(negedge vif.clk_i);
      if (address_fire) begin
        vif.s_axi_awvalid = 0;
        address_done = 1;
      end
      if (data_fire) begin
        vif.s_axi_wvalid = 0;
        data_done = 1;
      end
      if (read_fire) begin
        vif.s_axi_arvalid = 0;
        read_done = 1;
      end
      if (wrote) begin
        vif.s_axi_bready = 0;
        write_open = 0;
      end
      if (answered) begin
        vif.s_axi_rready = 0;
        read_open = 0;
      end
    end

    if (wrote && write.resp != RESP_OKAY)
      coverage.sample_refusal(1, write.addr, write.data, soft_reset);
    note_write(write, okay, write.accepted + 1);
    if (answered && read.resp != RESP_OKAY) coverage.sample_refusal(0, read.addr, '0, soft_reset);
    report_info($sformatf(
                "%s: write accepted in %0d and answered in %0d, read presented in A + %0d, accepted in A + %0d and answered in A + %0d",
                where(
                    write
                ),
                write.accepted,
                write.responded,
                read.presented - write.accepted,
                read.accepted - write.accepted,
                read.responded - write.accepted
                ));
    end_access();
    write_open = 0;
    read_open  = 0;
  endtask

  // The model gives an untimed access a window, so the log says where it fell
  local function void note_untimed(tb_axi_op op);
    longint phase;
    int slot = cs.slot_at(op.accepted - cs.m0, phase);
    report_info($sformatf(
                "%s: untimed, presented in %0d, accepted in %0d (slot %0d phase %0d), answered in %0d",
                where(op), op.presented - cs.m0, op.accepted - cs.m0, slot, phase,
                op.responded - cs.m0));
  endfunction

  // The first marker lands a little later at a seed-dependent phase
  virtual task setup_end();
    cs.m0 = now_cycle + 16 + $urandom_range(SLOT_CYCLES - 1, 0);
  endtask

  task run();
    idle_bus();
    hard_reset(INITIAL_RESET_CYCLES);
    fork
      watch_responses();
    join_none

    foreach (cs.ops[i]) begin
      tb_axi_op op = cs.ops[i];
      // Run by the write before it
      if (op.slot == SLOT_WITH || op.slot == SLOT_AFTER) continue;
      prompt_next = i + 1 < cs.ops.size() && cs.ops[i+1].slot == SLOT_PROMPT;

      // Start cycle
      if (op.slot >= 0) begin
        longint start;
        if (cs.m0 < 0) begin
          report_error($sformatf("%s: timed operation before SETUP_END", where(op)));
          continue;
        end
        start = cs.marker_cycle(op.slot) + op.phase;
        if (done_cycle >= start)
          report_error($sformatf(
                       "%s: cannot start in cycle %0d, previous operation ran until %0d",
                       where(
                           op
                       ),
                       start,
                       done_cycle
                       ));
        wait_until(start);
      end else begin
        wait_until(done_cycle + 1);
      end

      if (op.slot == SLOT_PROMPT && i > 0)
        report_info($sformatf(
                    "%s: presented in cycle A + %0d of the previous access",
                    where(
                        op
                    ),
                    now_cycle - cs.ops[i-1].accepted
                    ));

      case (op.kind)
        OP_WRITE:
        if (i + 1 < cs.ops.size() && cs.ops[i+1].slot == SLOT_WITH) do_write_read(op, cs.ops[i+1]);
        else if (i + 1 < cs.ops.size() && cs.ops[i+1].slot == SLOT_AFTER)
          do_write_reset(op, cs.ops[i+1]);
        else do_write(op);
        OP_READ:
        if (i + 1 < cs.ops.size() && cs.ops[i+1].slot == SLOT_AFTER) do_read_reset(op, cs.ops[i+1]);
        else do_read(op);
        OP_HRST: run_hard_reset(op);
        OP_SETUP_END: setup_end();
        OP_END: begin
          while (!sink.done) @(negedge vif.clk_i);
          return;
        end
        default: ;
      endcase
      if (op.slot == SLOT_UNTIMED && cs.m0 >= 0 && op.kind inside {OP_WRITE, OP_READ}) note_untimed(op);
    end
  endtask
endclass
