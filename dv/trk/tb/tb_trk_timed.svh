// Host accesses of timed.txt, each presented in its own traffic cycle while the traffic runs

class tb_trk_timed extends tb_axi_port #(virtual tb_trk_if);
  tb_trk_case cs;
  bit done;
  // From presentation to the falling edge after the response or the cut
  bit open;

  function new(virtual tb_trk_if vif, tb_trk_case cs);
    super.new(vif);
    this.cs = cs;
  endfunction

  virtual function string where(tb_bus_op op);
    tb_trk_op trk_op;
    if ($cast(trk_op, op)) return $sformatf("%s:%0d '%s'", trk_op.path, op.line_number, op.text);
    return super.where(op);
  endfunction

  // Starts at the falling edge of traffic cycle 0, which is absolute cycle start. The response
  // ready signals stay high throughout, so every response is taken in the cycle it is presented.
  task play(longint start);
    if (cs.timed_ops.size() > 0) begin
      vif.s_axi_bready = 1;
      vif.s_axi_rready = 1;
    end
    foreach (cs.timed_ops[i]) begin
      tb_trk_timed_op op = cs.timed_ops[i];
      if (now_cycle > start + op.at)
        report_error($sformatf(
                     "%s: due in traffic cycle %0d, the access before it ran until %0d",
                     where(
                         op
                     ),
                     op.at,
                     now_cycle - start
                     ));
      wait_until(start + op.at);
      present(op, start);
    end
    idle_bus();
    done = 1;
  endtask

  local task present(tb_trk_timed_op op, longint start);
    bit write = op.kind == TRK_WRITE;
    bit address_done = 0;
    bit data_done = !write;
    int cycles = 0;
    longint cut_at = -1;

    if (write) begin
      vif.s_axi_awvalid = 1;
      vif.s_axi_awaddr  = op.addr;
      vif.s_axi_awprot  = '0;
      vif.s_axi_wvalid  = 1;
      vif.s_axi_wdata   = op.data;
      vif.s_axi_wstrb   = '1;
    end else begin
      vif.s_axi_arvalid = 1;
      vif.s_axi_araddr  = op.addr;
      vif.s_axi_arprot  = '0;
    end
    op.presented = now_cycle;
    open = 1;

    forever begin
      bit address_fire;
      bit data_fire;
      bit response;
      #(SETTLE_PS);
      address_fire = write ? vif.s_axi_awvalid && vif.s_axi_awready :
          vif.s_axi_arvalid && vif.s_axi_arready;
      data_fire = write && vif.s_axi_wvalid && vif.s_axi_wready;
      if ((address_fire || address_done) && (data_fire || data_done) && op.accepted < 0)
        op.accepted = now_cycle;
      response = write ? vif.s_axi_bvalid : vif.s_axi_rvalid;
      if (!response && !vif.rst_ni) begin
        cut_at = now_cycle;
        break;
      end
      if (response) begin
        if (op.accepted < 0 || op.accepted == now_cycle)
          report_error($sformatf("%s: response before the access was accepted", where(op)));
        op.responded = now_cycle;
        break;
      end
      if (++cycles > AXI_TIMEOUT) begin
        report_error($sformatf("%s: no response within %0d cycles", where(op), AXI_TIMEOUT));
        break;
      end
      @(negedge vif.clk_i);
      if (address_fire) begin
        address_done = 1;
        if (write) vif.s_axi_awvalid = 0;
        else vif.s_axi_arvalid = 0;
      end
      if (data_fire) begin
        data_done = 1;
        vif.s_axi_wvalid = 0;
      end
    end

    if (op.cut || cut_at >= 0) check_cut(op, start, cut_at);
    else check(op, start);
    @(negedge vif.clk_i);
    vif.s_axi_awvalid = 0;
    vif.s_axi_wvalid  = 0;
    vif.s_axi_arvalid = 0;
    open = 0;
  endtask

  // rst_ni falls while the access waits for its response, a write or read that the model store
  // answers
  local function void check_cut(tb_trk_timed_op op, longint start, longint cut_at);
    if (!op.cut) begin
      report_error($sformatf("%s: rst_ni fell in traffic cycle %0d before the response", where(op),
                             cut_at - start));
      return;
    end
    if (op.accepted < 0 || op.accepted - start != op.accept)
      report_error($sformatf("%s: accepted in traffic cycle %0d, expected %0d", where(op),
                             op.accepted < 0 ? -1 : op.accepted - start, op.accept));
    if (cut_at < 0) report_error($sformatf("%s: answered, expected no response", where(op)));
    else if (cut_at - start != op.respond)
      report_error($sformatf("%s: rst_ni fell in traffic cycle %0d, expected %0d", where(op),
                             cut_at - start, op.respond));
  endfunction

  local function void check(tb_trk_timed_op op, longint start);
    logic [1:0] resp = op.kind == TRK_WRITE ? vif.s_axi_bresp : vif.s_axi_rresp;
    if (op.accepted < 0) return;
    if (op.accepted - start != op.accept)
      report_error($sformatf(
                   "%s: accepted in traffic cycle %0d, expected %0d",
                   where(
                       op
                   ),
                   op.accepted - start,
                   op.accept
                   ));
    if (op.responded < 0) return;
    if (op.respond_bound) begin
      if (op.responded - start < op.accept + 2 || op.responded - start > op.respond)
        report_error($sformatf(
                     "%s: answered in traffic cycle %0d, expected %0d to %0d",
                     where(
                         op
                     ),
                     op.responded - start,
                     op.accept + 2,
                     op.respond
                     ));
    end else if (op.responded - start != op.respond)
      report_error($sformatf(
                   "%s: answered in traffic cycle %0d, expected %0d",
                   where(
                       op
                   ),
                   op.responded - start,
                   op.respond
                   ));
    if (resp != op.resp)
      report_error($sformatf("%s: response %0d, expected %0d", where(op), resp, op.resp));
    else if (op.kind == TRK_READ && (vif.s_axi_rdata & op.mask) != (op.data & op.mask))
      report_error($sformatf(
                   "%s: read %08h, expected %08h under mask %08h",
                   where(
                       op
                   ),
                   vif.s_axi_rdata,
                   op.data,
                   op.mask
                   ));
  endfunction
endclass
