// Register block. We serve one AXI4-Lite transaction at a time and hold the
// configuration, the staged trigger menu, the error counters and the interrupt
// state. Model window accesses and the bank bits of STATUS come from the model
// store over the request port.
module ashl_regs
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    ashl_axil_if.slave axi,
    ashl_csr_if.regs csr,
    ashl_model_request_if.regs model_request,
    ashl_reg_request_if.master reg_request,
    output logic dp_rst_no,
    output logic irq_o
);

  // Identification values
  localparam config_reg_t ConfigWord = '{
      lanes: 8'(NUM_LANES),
      features: 8'(NUM_FEATURES),
      classes: 3'(NUM_CLASSES),
      cascade: CASCADE,
      trees_per_engine: 4'(TREES_PER_ENGINE),
      engines: 8'(NUM_ENGINES)
  };
  localparam version_reg_t VersionWord = '{
      reserved: '0,
      major: 8'(VERSION_MAJOR),
      minor: 8'(VERSION_MINOR)
  };

  if (int'(ConfigWord.lanes) != NUM_LANES || int'(ConfigWord.features) != NUM_FEATURES
      || int'(ConfigWord.classes) != NUM_CLASSES
      || int'(ConfigWord.trees_per_engine) != TREES_PER_ENGINE
      || int'(ConfigWord.engines) != NUM_ENGINES) begin : g_config_fit
    $error("a build size does not fit its CONFIG field");
  end

  // Address classes
  // Most classes look at the page bits alone, which leaves the low address bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_model_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr >= REG_MODEL_ADDR && addr <= REG_GEN_ACTIVE && addr[1:0] == 2'b00;
  endfunction

  function automatic logic is_lane_err_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr[15:8] == REG_LANE_ERR[15:8] && addr[1:0] == 2'b00;
  endfunction

  function automatic logic is_trig_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr[15:7] == REG_TRIG[15:7] && addr[3:2] != 2'b11 && addr[1:0] == 2'b00;
  endfunction

  function automatic logic is_mon_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr >= REG_MON_FIRST && addr <= REG_MON_LAST && addr[1:0] == 2'b00;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Front end
  logic wr_judged;
  logic wr_local;
  logic wr_forward;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [AXI_DATA_W-1:0] w_data;
  logic rd_forward;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic forward_done;
  logic forward_err;
  logic [AXI_DATA_W-1:0] forward_data;
  logic write_refused;
  logic read_refused;

  logic wr_refuse;
  logic wr_model;
  logic wr_mon;
  logic rd_refuse;
  logic rd_model;
  logic rd_mon;
  logic [AXI_DATA_W-1:0] rd_data;
  logic refused_event;
  logic [LAT_W-1:0] lmin;

  logic mon_wait_q;
  logic mon_resp;
  logic [AXI_DATA_W-1:0] model_data;

  // Control and configuration
  logic soft_reset;
  logic in_soft_reset;
  cfg_t cfg_q;
  trig_cfg_t [NUM_TRIG-1:0] menu_q;
  logic menu_commit_q;

  // Interrupts, sticky errors and counters
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [NUM_IRQ-1:0] irq_event;
  logic [2:0] err_sticky;
  logic [2:0] err_event;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] err_sticky_next;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [COUNTER_W-1:0] sbe_count;
  logic [COUNTER_W-1:0] dbe_count;
  logic [COUNTER_W-1:0] missing_count;
  logic [COUNTER_W-1:0] marker_count;
  logic [COUNTER_W-1:0] cascade_count;
  logic [COUNTER_W-1:0] lane_count;
  logic [NUM_LANE_ERR_KINDS-1:0][NUM_LANES-1:0] lane_event;

  ashl_axil_slave u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi            (axi),
      .write_o        (wr_judged),
      .write_local_o  (wr_local),
      .write_forward_o(wr_forward),
      .write_addr_o   (aw_addr),
      .write_data_o   (w_data),
      .write_refuse_i (wr_refuse),
      .write_forward_i(wr_model || wr_mon),
      .read_forward_o (rd_forward),
      .read_addr_o    (ar_addr),
      .read_refuse_i  (rd_refuse),
      .read_forward_i (rd_model || rd_mon),
      .read_data_i    (rd_data),
      .forward_done_i (forward_done),
      .forward_err_i  (forward_err),
      .forward_data_i (forward_data),
      .write_refused_o(write_refused),
      .read_refused_o (read_refused)
  );

  // Intrinsic latency
  assign lmin = CASCADE ? LAT_W'(L_MIN_CASC_BASE) + LAT_W'(cfg_q.casc_wait) : LAT_W'(L_MIN);

  // Write decode
  // The front end refuses a partial strobe before this decode is asked.
  always_comb begin
    wr_refuse = 1'b0;
    wr_model  = 1'b0;
    wr_mon    = 1'b0;

    if (is_model_addr(aw_addr)) begin
      wr_model = 1'b1;
    end else if (is_mon_addr(aw_addr)) begin
      wr_mon = 1'b1;
    end else if (is_lane_err_addr(aw_addr)) begin
      wr_refuse = 1'b0;
    end else if (is_trig_addr(aw_addr)) begin
      wr_refuse = CASCADE || csr.menu_pending;
    end else begin
      unique case (aw_addr)
        REG_ID, REG_CONFIG, REG_VERSION, REG_STATUS, REG_LMIN, REG_LANE_LOCKED: ;
        REG_CTRL, REG_LANE_ENABLE, REG_LOCK_CFG: ;
        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STICKY: ;
        REG_DEFAULT_DECISION, REG_MENU_COMMIT, REG_MENU_STATUS: wr_refuse = CASCADE;
        REG_SBE_COUNT, REG_DBE_COUNT, REG_MISSING_COUNT, REG_MARKER_ERRORS: ;
        REG_CASCADE_ERRORS: ;
        REG_RX_OFFSET: begin
          wr_refuse = !soft_reset || w_data[RX_OFFSET_W-1:0] < RX_OFFSET_W'(RX_OFFSET_MIN);
        end
        REG_LATENCY: begin
          wr_refuse = !soft_reset || w_data[LAT_W-1:0] < lmin || w_data[LAT_W-1:0] > LAT_W'(L_MAX);
        end
        REG_CASCADE_CFG: begin
          wr_refuse = !soft_reset
                      || (CASCADE && LAT_W'(L_MIN_CASC_BASE) + LAT_W'(w_data[7:4]) > cfg_q.latency);
        end
        default: wr_refuse = 1'b1;
      endcase
    end
  end

  function automatic logic write_hit(logic [AXI_ADDR_W-1:0] addr);
    return wr_local && aw_addr == addr;
  endfunction

  // Read decode
  always_comb begin
    rd_refuse = 1'b0;
    rd_model  = 1'b0;
    rd_mon    = 1'b0;
    rd_data   = '0;

    if (is_model_addr(ar_addr) || ar_addr == REG_STATUS) begin
      rd_model = 1'b1;
    end else if (is_mon_addr(ar_addr)) begin
      rd_mon = 1'b1;
    end else if (is_lane_err_addr(ar_addr)) begin
      rd_data = AXI_DATA_W'(lane_count);
    end else if (is_trig_addr(ar_addr)) begin
      rd_refuse = CASCADE;
      unique case (ar_addr[3:2])
        2'd0: begin
          rd_data[0] = menu_q[ar_addr[6:4]].enable;
          rd_data[2:1] = menu_q[ar_addr[6:4]].class_sel;
          rd_data[3] = menu_q[ar_addr[6:4]].source;
          rd_data[11:8] = menu_q[ar_addr[6:4]].veto_mask;
        end
        2'd1: rd_data[15:0] = menu_q[ar_addr[6:4]].thresh;
        default: rd_data[PRESCALE_W-1:0] = menu_q[ar_addr[6:4]].prescale;
      endcase
    end else begin
      unique case (ar_addr)
        REG_ID: rd_data = BLOCK_ID;
        REG_CONFIG: rd_data = ConfigWord;
        REG_VERSION: rd_data = VersionWord;
        REG_CTRL: rd_data[0] = soft_reset;
        REG_RX_OFFSET: rd_data[RX_OFFSET_W-1:0] = cfg_q.rx_offset;
        REG_LATENCY: rd_data[LAT_W-1:0] = cfg_q.latency;
        REG_LMIN: rd_data[LAT_W-1:0] = lmin;
        REG_LANE_ENABLE: rd_data[NUM_LANES-1:0] = cfg_q.lane_enable;
        REG_LOCK_CFG: rd_data[15:0] = {cfg_q.lock_bad, cfg_q.lock_good};
        REG_LANE_LOCKED: rd_data[NUM_LANES-1:0] = csr.lane_locked;
        REG_DEFAULT_DECISION: begin
          rd_refuse = CASCADE;
          rd_data[NUM_TRIG:0] = {cfg_q.default_accept, cfg_q.default_trig};
        end
        REG_CASCADE_CFG: rd_data[7:0] = {cfg_q.casc_wait, 3'b000, cfg_q.casc_ignore};
        REG_IRQ_STATUS: rd_data[NUM_IRQ-1:0] = irq_status;
        REG_IRQ_ENABLE: rd_data[NUM_IRQ-1:0] = irq_enable;
        REG_ERR_STICKY: rd_data[2:0] = err_sticky;
        REG_SBE_COUNT: rd_data[COUNTER_W-1:0] = sbe_count;
        REG_DBE_COUNT: rd_data[COUNTER_W-1:0] = dbe_count;
        REG_MISSING_COUNT: rd_data[COUNTER_W-1:0] = missing_count;
        REG_MARKER_ERRORS: rd_data[COUNTER_W-1:0] = marker_count;
        REG_CASCADE_ERRORS: rd_data[COUNTER_W-1:0] = cascade_count;
        REG_MENU_COMMIT: rd_refuse = CASCADE;
        REG_MENU_STATUS: begin
          rd_refuse = CASCADE;
          rd_data[0] = csr.menu_pending;
          rd_data[16+:XID_W] = csr.menu_first_xid;
        end
        default: rd_refuse = 1'b1;
      endcase
    end
  end

  // Model store requests
  ashl_reg_model_port u_model_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (wr_forward && wr_model),
      .write_addr_i   (aw_addr),
      .write_data_i   (w_data),
      .read_i         (rd_forward && rd_model),
      .read_addr_i    (ar_addr),
      .seq_locked_i   (csr.seq_locked),
      .in_soft_reset_i(in_soft_reset),
      .model_request  (model_request),
      .read_data_o    (model_data)
  );

  // Monitor page requests
  // We send the request in the judging cycle, so that a monitor register takes a
  // write at the end of that cycle like a local one. The answer comes later.
  assign reg_request.req   = (wr_forward && wr_mon) || (rd_forward && rd_mon);
  assign reg_request.we    = wr_judged;
  assign reg_request.addr  = wr_judged ? aw_addr : ar_addr;
  assign reg_request.wdata = w_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mon_wait_q <= 1'b0;
    end else if (wr_forward || rd_forward) begin
      mon_wait_q <= reg_request.req;
    end
  end

  // Answers of forwarded accesses
  assign mon_resp = reg_request.ack || reg_request.err;
  assign forward_done = mon_wait_q ? mon_resp : model_request.ack;
  assign forward_err = mon_wait_q ? reg_request.err : model_request.err;
  assign forward_data = mon_wait_q ? reg_request.rdata : model_data;

  assign refused_event = write_refused || read_refused;

  // Control and soft reset
  ashl_reg_ctrl u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write_hit(REG_CTRL)),
      .wdata_i        (w_data[1:0]),
      .soft_reset_o   (soft_reset),
      .in_soft_reset_o(in_soft_reset),
      .dp_rst_no      (dp_rst_no)
  );

  assign csr.soft_reset = in_soft_reset;

  // Configuration register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q.rx_offset      <= RX_OFFSET_W'(RX_OFFSET_MIN);
      cfg_q.latency        <= LAT_W'(80);
      cfg_q.lane_enable    <= '1;
      cfg_q.lock_good      <= 8'd4;
      cfg_q.lock_bad       <= 8'd2;
      cfg_q.default_trig   <= '0;
      cfg_q.default_accept <= 1'b0;
      cfg_q.casc_ignore    <= 1'b0;
      cfg_q.casc_wait      <= '0;
    end else begin
      if (write_hit(REG_RX_OFFSET)) cfg_q.rx_offset <= w_data[RX_OFFSET_W-1:0];
      if (write_hit(REG_LATENCY)) cfg_q.latency <= w_data[LAT_W-1:0];
      if (write_hit(REG_LANE_ENABLE)) cfg_q.lane_enable <= w_data[NUM_LANES-1:0];
      if (write_hit(REG_LOCK_CFG)) begin
        cfg_q.lock_good <= w_data[7:0];
        cfg_q.lock_bad  <= w_data[15:8];
      end
      if (write_hit(REG_DEFAULT_DECISION)) begin
        cfg_q.default_trig   <= w_data[NUM_TRIG-1:0];
        cfg_q.default_accept <= w_data[NUM_TRIG];
      end
      if (write_hit(REG_CASCADE_CFG)) begin
        cfg_q.casc_ignore <= w_data[0];
        cfg_q.casc_wait   <= w_data[7:4];
      end
    end
  end

  assign csr.cfg = cfg_q;

  // Staged trigger menu
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      menu_q        <= '0;
      menu_commit_q <= 1'b0;
    end else begin
      if (wr_local && is_trig_addr(aw_addr)) begin
        unique case (aw_addr[3:2])
          2'd0: begin
            menu_q[aw_addr[6:4]].enable    <= w_data[0];
            menu_q[aw_addr[6:4]].class_sel <= w_data[2:1];
            menu_q[aw_addr[6:4]].source    <= w_data[3];
            menu_q[aw_addr[6:4]].veto_mask <= w_data[11:8];
          end
          2'd1: menu_q[aw_addr[6:4]].thresh <= w_data[15:0];
          default: menu_q[aw_addr[6:4]].prescale <= w_data[PRESCALE_W-1:0];
        endcase
      end
      menu_commit_q <= write_hit(REG_MENU_COMMIT) && w_data[0] && !csr.menu_pending;
    end
  end

  assign csr.menu = menu_q;
  assign csr.menu_commit = menu_commit_q;

  // Interrupt status and enable
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LINK_ERROR] = csr.link_flagged;
    irq_event[IRQ_LOCK_LOST] = csr.lock_lost;
    irq_event[IRQ_MARKER_ERROR] = csr.marker_error;
    irq_event[IRQ_MODEL_SBE] = csr.model_sbe;
    irq_event[IRQ_MODEL_DBE] = csr.model_dbe;
    irq_event[IRQ_SWAP_DONE] = model_request.swap_done;
    irq_event[IRQ_MISSING] = csr.missing;
    irq_event[IRQ_CASCADE_ERROR] = csr.cascade_error;
    irq_event[IRQ_REFUSED] = refused_event;
    irq_event[IRQ_XFORM] = csr.xform_flagged;
    irq_event[IRQ_SEQ_LOCKED] = csr.seq_locked_event;
    irq_event[IRQ_RATE_DONE] = csr.rate_done;
    irq_event[IRQ_SPY_FROZEN] = csr.spy_frozen;
    irq_event[IRQ_PB_DONE] = csr.pb_done;
  end

  ashl_reg_irq #(
      .WIDTH(NUM_IRQ)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (irq_event),
      .status_write_i(write_hit(REG_IRQ_STATUS)),
      .enable_write_i(write_hit(REG_IRQ_ENABLE)),
      .wdata_i       (w_data[NUM_IRQ-1:0]),
      .status_o      (irq_status),
      .enable_o      (irq_enable),
      .irq_o         (irq_o)
  );

  assign err_event = {
    model_request.swap_cancelled, model_request.shadow_write_refused, refused_event
  };

  ashl_reg_w1c #(
      .WIDTH(3)
  ) u_err_sticky (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_i      (err_event),
      .clear_i      (write_hit(REG_ERR_STICKY)),
      .clear_mask_i (w_data[2:0]),
      .status_o     (err_sticky),
      .status_next_o(err_sticky_next)
  );

  // Error counters
  ashl_reg_counter u_sbe_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(csr.model_sbe),
      .clear_i (write_hit(REG_SBE_COUNT)),
      .count_o (sbe_count)
  );

  ashl_reg_counter u_dbe_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(csr.model_dbe),
      .clear_i (write_hit(REG_DBE_COUNT)),
      .count_o (dbe_count)
  );

  ashl_reg_counter u_missing_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(csr.missing),
      .clear_i (write_hit(REG_MISSING_COUNT)),
      .count_o (missing_count)
  );

  ashl_reg_counter u_marker_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(csr.marker_error),
      .clear_i (write_hit(REG_MARKER_ERRORS)),
      .count_o (marker_count)
  );

  ashl_reg_counter u_cascade_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(csr.cascade_error),
      .clear_i (write_hit(REG_CASCADE_ERRORS)),
      .count_o (cascade_count)
  );

  assign lane_event[LANE_ERR_CRC] = csr.lane_crc;
  assign lane_event[LANE_ERR_LENGTH] = csr.lane_length;
  assign lane_event[LANE_ERR_TIMING] = csr.lane_timing;
  assign lane_event[LANE_ERR_XID] = csr.lane_xid;

  ashl_reg_lane_err u_lane_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .event_i     (lane_event),
      .write_i     (wr_local),
      .write_addr_i(aw_addr),
      .read_addr_i (ar_addr),
      .read_count_o(lane_count)
  );

endmodule
