// Host operations of setup.txt and final.txt, each started after the previous one has completed

class tb_trk_host extends tb_axi_port #(virtual tb_trk_if);
  // From presentation to the falling edge after the response is taken
  bit open;

  function new(virtual tb_trk_if vif);
    super.new(vif);
  endfunction

  virtual function string where(tb_bus_op op);
    tb_trk_op trk_op;
    if ($cast(trk_op, op)) return $sformatf("%s:%0d '%s'", trk_op.path, op.line_number, op.text);
    return super.where(op);
  endfunction

  task reset();
    idle_bus();
    hold_reset(INITIAL_RESET_CYCLES);
  endtask

  // The response ready is held back for 0 to 3 cycles at random
  task run(tb_trk_op ops[$]);
    foreach (ops[i]) begin
      tb_trk_op op = ops[i];
      longint effect_cycle;
      bit taken;

      wait_until(done_cycle + 1);
      if (op.kind == TRK_PAUSE) begin
        done_cycle += op.cycles;
        continue;
      end
      open = 1;
      if (op.kind == TRK_WRITE) write(op, $urandom_range(3, 0), taken, effect_cycle);
      else read(op, $urandom_range(3, 0), taken);
      end_access();
      open = 0;
    end
  endtask

  // Returns at the falling edge of the cycle after the last operation
  task wait_done();
    wait_until(done_cycle + 1);
  endtask
endclass
