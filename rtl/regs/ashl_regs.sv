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

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [COUNTER_W-1:0] CountMax = '1;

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

  typedef enum logic [2:0] {
    StIdle,
    StCollect,
    StWrite,
    StRead,
    StModel,
    StWriteResp,
    StReadResp,
    StMon
  } state_e;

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

  function automatic logic [COUNTER_W-1:0] count_next(logic [COUNTER_W-1:0] value, logic increment,
                                                      logic clear);
    if (clear) return COUNTER_W'(increment);
    if (increment && value != CountMax) return value + 1'b1;
    return value;
  endfunction

  state_e state_q;
  state_e state_d;

  logic aw_have_q;
  logic aw_have_d;
  logic w_have_q;
  logic w_have_d;
  logic ar_have_q;
  logic ar_have_d;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [AXI_ADDR_W-1:0] aw_addr_d;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_DATA_W-1:0] w_data_d;
  logic [3:0] w_strb_q;
  logic [3:0] w_strb_d;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [AXI_ADDR_W-1:0] ar_addr_d;

  logic awready_q;
  logic wready_q;
  logic arready_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [AXI_DATA_W-1:0] rdata_q;

  logic aw_take;
  logic w_take;
  logic ar_take;

  logic wr_refuse;
  logic wr_model;
  logic wr_local;
  logic rd_refuse;
  logic rd_model;
  logic wr_mon;
  logic rd_mon;
  logic mon_resp;
  logic rreq_we_q;
  logic [AXI_DATA_W-1:0] rd_data;
  logic refused_event;
  logic [LAT_W-1:0] lmin;

  logic model_req_q;
  logic model_we_q;
  logic [AXI_ADDR_W-1:0] model_addr_q;
  logic [AXI_DATA_W-1:0] model_wdata_q;
  logic status_read_q;

  // Control and configuration
  logic soft_reset_q;
  logic soft_reset_d;
  logic relock_d;
  logic in_soft_reset_q;
  logic dp_rst_nq;
  cfg_t cfg_q;
  trig_cfg_t [NUM_TRIG-1:0] menu_q;
  logic menu_commit_q;

  // Interrupts, sticky errors and counters
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_status_d;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_IRQ-1:0] irq_enable_d;
  logic [NUM_IRQ-1:0] irq_event;
  logic irq_q;
  logic [2:0] err_sticky_q;
  logic [2:0] err_sticky_d;
  logic [2:0] err_event;

  logic [COUNTER_W-1:0] sbe_count_q;
  logic [COUNTER_W-1:0] dbe_count_q;
  logic [COUNTER_W-1:0] missing_count_q;
  logic [COUNTER_W-1:0] marker_count_q;
  logic [COUNTER_W-1:0] cascade_count_q;
  logic [COUNTER_W-1:0] lane_count_q[NUM_LANES][NUM_LANE_ERR_KINDS];
  logic [NUM_LANE_ERR_KINDS-1:0][NUM_LANES-1:0] lane_event;

  // AXI ports
  assign axi.awready = awready_q;
  assign axi.wready = wready_q;
  assign axi.arready = arready_q;
  assign axi.bvalid = bvalid_q;
  assign axi.bresp = bresp_q;
  assign axi.rvalid = rvalid_q;
  assign axi.rresp = rresp_q;
  assign axi.rdata = rdata_q;

  assign aw_take = axi.awvalid && awready_q;
  assign w_take = axi.wvalid && wready_q;
  assign ar_take = axi.arvalid && arready_q;

  // Transaction sequencing
  always_comb begin
    state_d   = state_q;
    aw_have_d = aw_have_q;
    w_have_d  = w_have_q;
    ar_have_d = ar_have_q;
    aw_addr_d = aw_addr_q;
    w_data_d  = w_data_q;
    w_strb_d  = w_strb_q;
    ar_addr_d = ar_addr_q;

    unique case (state_q)
      StIdle, StCollect: begin
        if (aw_take) begin
          aw_have_d = 1'b1;
          aw_addr_d = axi.awaddr;
        end
        if (w_take) begin
          w_have_d = 1'b1;
          w_data_d = axi.wdata;
          w_strb_d = axi.wstrb;
        end
        if (ar_take) begin
          ar_have_d = 1'b1;
          ar_addr_d = axi.araddr;
        end

        if (aw_have_d && w_have_d) state_d = StWrite;
        else if (aw_have_d || w_have_d) state_d = StCollect;
        else if (ar_have_d) state_d = StRead;
      end
      StWrite: begin
        aw_have_d = 1'b0;
        w_have_d  = 1'b0;
        state_d   = wr_model ? StModel : wr_mon ? StMon : StWriteResp;
      end
      StRead: begin
        ar_have_d = 1'b0;
        state_d   = rd_model ? StModel : rd_mon ? StMon : StReadResp;
      end
      StMon: begin
        if (mon_resp) state_d = rreq_we_q ? StWriteResp : StReadResp;
      end
      StModel: begin
        if (model_request.ack) state_d = model_we_q ? StWriteResp : StReadResp;
      end
      StWriteResp: begin
        // A read accepted together with the write waits here until B is taken.
        if (axi.bready) state_d = ar_have_q ? StRead : StIdle;
      end
      StReadResp: begin
        if (axi.rready) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      aw_have_q <= 1'b0;
      w_have_q  <= 1'b0;
      ar_have_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      aw_have_q <= aw_have_d;
      w_have_q  <= w_have_d;
      ar_have_q <= ar_have_d;
      awready_q <= state_d == StIdle || (state_d == StCollect && !aw_have_d);
      wready_q  <= state_d == StIdle || (state_d == StCollect && !w_have_d);
      arready_q <= state_d == StIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_addr_q <= aw_addr_d;
    w_data_q  <= w_data_d;
    w_strb_q  <= w_strb_d;
    ar_addr_q <= ar_addr_d;
  end

  // Intrinsic latency
  assign lmin = CASCADE ? LAT_W'(L_MIN_CASC_BASE) + LAT_W'(cfg_q.casc_wait) : LAT_W'(L_MIN);

  // Write decode
  always_comb begin
    wr_refuse = 1'b0;
    wr_model  = 1'b0;
    wr_mon    = 1'b0;

    if (w_strb_q != 4'hF) begin
      wr_refuse = 1'b1;
    end else if (is_model_addr(aw_addr_q)) begin
      wr_model = 1'b1;
    end else if (is_mon_addr(aw_addr_q)) begin
      wr_mon = 1'b1;
    end else if (is_lane_err_addr(aw_addr_q)) begin
      wr_refuse = 1'b0;
    end else if (is_trig_addr(aw_addr_q)) begin
      wr_refuse = CASCADE || csr.menu_pending;
    end else begin
      unique case (aw_addr_q)
        REG_ID, REG_CONFIG, REG_VERSION, REG_STATUS, REG_LMIN, REG_LANE_LOCKED: ;
        REG_CTRL, REG_LANE_ENABLE, REG_LOCK_CFG: ;
        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STICKY: ;
        REG_DEFAULT_DECISION, REG_MENU_COMMIT, REG_MENU_STATUS: wr_refuse = CASCADE;
        REG_SBE_COUNT, REG_DBE_COUNT, REG_MISSING_COUNT, REG_MARKER_ERRORS: ;
        REG_CASCADE_ERRORS: ;
        REG_RX_OFFSET: begin
          wr_refuse = !soft_reset_q || w_data_q[RX_OFFSET_W-1:0] < RX_OFFSET_W'(RX_OFFSET_MIN);
        end
        REG_LATENCY: begin
          wr_refuse = !soft_reset_q || w_data_q[LAT_W-1:0] < lmin
                      || w_data_q[LAT_W-1:0] > LAT_W'(L_MAX);
        end
        REG_CASCADE_CFG: begin
          wr_refuse = !soft_reset_q
                      || (CASCADE && LAT_W'(L_MIN_CASC_BASE) + LAT_W'(w_data_q[7:4]) > cfg_q.latency);
        end
        default: wr_refuse = 1'b1;
      endcase
    end
  end

  assign wr_local = state_q == StWrite && !wr_refuse && !wr_model && !wr_mon;

  function automatic logic write_hit(logic [AXI_ADDR_W-1:0] addr);
    return wr_local && aw_addr_q == addr;
  endfunction

  // Read decode
  always_comb begin
    rd_refuse = 1'b0;
    rd_model  = 1'b0;
    rd_mon    = 1'b0;
    rd_data   = '0;

    if (is_model_addr(ar_addr_q) || ar_addr_q == REG_STATUS) begin
      rd_model = 1'b1;
    end else if (is_mon_addr(ar_addr_q)) begin
      rd_mon = 1'b1;
    end else if (is_lane_err_addr(ar_addr_q)) begin
      rd_data = AXI_DATA_W'(lane_count_q[ar_addr_q[7:4]][ar_addr_q[3:2]]);
    end else if (is_trig_addr(ar_addr_q)) begin
      rd_refuse = CASCADE;
      unique case (ar_addr_q[3:2])
        2'd0: begin
          rd_data[0] = menu_q[ar_addr_q[6:4]].enable;
          rd_data[2:1] = menu_q[ar_addr_q[6:4]].class_sel;
          rd_data[3] = menu_q[ar_addr_q[6:4]].source;
          rd_data[11:8] = menu_q[ar_addr_q[6:4]].veto_mask;
        end
        2'd1: rd_data[15:0] = menu_q[ar_addr_q[6:4]].thresh;
        default: rd_data[PRESCALE_W-1:0] = menu_q[ar_addr_q[6:4]].prescale;
      endcase
    end else begin
      unique case (ar_addr_q)
        REG_ID: rd_data = BLOCK_ID;
        REG_CONFIG: rd_data = ConfigWord;
        REG_VERSION: rd_data = VersionWord;
        REG_CTRL: rd_data[0] = soft_reset_q;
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
        REG_IRQ_STATUS: rd_data[NUM_IRQ-1:0] = irq_status_q;
        REG_IRQ_ENABLE: rd_data[NUM_IRQ-1:0] = irq_enable_q;
        REG_ERR_STICKY: rd_data[2:0] = err_sticky_q;
        REG_SBE_COUNT: rd_data[COUNTER_W-1:0] = sbe_count_q;
        REG_DBE_COUNT: rd_data[COUNTER_W-1:0] = dbe_count_q;
        REG_MISSING_COUNT: rd_data[COUNTER_W-1:0] = missing_count_q;
        REG_MARKER_ERRORS: rd_data[COUNTER_W-1:0] = marker_count_q;
        REG_CASCADE_ERRORS: rd_data[COUNTER_W-1:0] = cascade_count_q;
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
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_req_q   <= 1'b0;
      model_we_q    <= 1'b0;
      model_addr_q  <= '0;
      model_wdata_q <= '0;
      status_read_q <= 1'b0;
    end else begin
      model_req_q <= 1'b0;
      if (state_q == StWrite && wr_model && !wr_refuse) begin
        model_req_q   <= 1'b1;
        model_we_q    <= 1'b1;
        model_addr_q  <= aw_addr_q;
        model_wdata_q <= w_data_q;
        status_read_q <= 1'b0;
      end else if (state_q == StRead && rd_model) begin
        model_req_q   <= 1'b1;
        model_we_q    <= 1'b0;
        model_addr_q  <= ar_addr_q == REG_STATUS ? REG_SWAP_STATUS : ar_addr_q;
        model_wdata_q <= '0;
        status_read_q <= ar_addr_q == REG_STATUS;
      end
    end
  end

  assign model_request.req   = model_req_q;
  assign model_request.we    = model_we_q;
  assign model_request.addr  = model_addr_q;
  assign model_request.wdata = model_wdata_q;

  // Monitor page requests
  // We send the request in the execute cycle, so that a monitor register takes a
  // write at the end of that cycle like a local one. The answer comes later.
  assign reg_request.req   = (state_q == StWrite && wr_mon) || (state_q == StRead && rd_mon);
  assign reg_request.we    = state_q == StWrite;
  assign reg_request.addr  = (state_q == StWrite) ? aw_addr_q : ar_addr_q;
  assign reg_request.wdata = w_data_q;
  assign mon_resp   = state_q == StMon && (reg_request.ack || reg_request.err);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rreq_we_q <= 1'b0;
    end else if (reg_request.req) begin
      rreq_we_q <= reg_request.we;
    end
  end

  // AXI responses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
      rvalid_q <= 1'b0;
      rresp_q  <= RespOkay;
      rdata_q  <= '0;
    end else begin
      if (state_q == StWrite && !wr_model && !wr_mon) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_refuse ? RespSlvErr : RespOkay;
      end else if (state_q == StModel && model_request.ack && model_we_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= model_request.err ? RespSlvErr : RespOkay;
      end else if (mon_resp && rreq_we_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= reg_request.err ? RespSlvErr : RespOkay;
      end else if (axi.bready) begin
        bvalid_q <= 1'b0;
      end

      if (state_q == StRead && !rd_model && !rd_mon) begin
        rvalid_q <= 1'b1;
        rresp_q  <= rd_refuse ? RespSlvErr : RespOkay;
        rdata_q  <= rd_refuse ? '0 : rd_data;
      end else if (state_q == StModel && model_request.ack && !model_we_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= model_request.err ? RespSlvErr : RespOkay;
        if (model_request.err) rdata_q <= '0;
        else if (status_read_q)
          rdata_q <= {27'd0, model_request.rdata[2:0], in_soft_reset_q, csr.seq_locked};
        else rdata_q <= model_request.rdata;
      end else if (mon_resp && !rreq_we_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= reg_request.err ? RespSlvErr : RespOkay;
        rdata_q  <= reg_request.err ? '0 : reg_request.rdata;
      end else if (axi.rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign refused_event = (state_q == StWrite && wr_refuse)
                       || (state_q == StRead && rd_refuse)
                       || (state_q == StModel && model_request.ack && model_request.err)
                       || (mon_resp && reg_request.err);

  // Control and soft reset
  always_comb begin
    soft_reset_d = soft_reset_q;
    relock_d = 1'b0;
    if (write_hit(REG_CTRL)) begin
      soft_reset_d = w_data_q[0];
      relock_d = w_data_q[1] && !soft_reset_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      soft_reset_q    <= 1'b1;
      in_soft_reset_q <= 1'b1;
      dp_rst_nq       <= 1'b0;
    end else begin
      soft_reset_q    <= soft_reset_d;
      in_soft_reset_q <= soft_reset_d || relock_d;
      dp_rst_nq       <= !(soft_reset_d || relock_d);
    end
  end

  assign dp_rst_no = dp_rst_nq;
  assign csr.soft_reset = in_soft_reset_q;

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
      if (write_hit(REG_RX_OFFSET)) cfg_q.rx_offset <= w_data_q[RX_OFFSET_W-1:0];
      if (write_hit(REG_LATENCY)) cfg_q.latency <= w_data_q[LAT_W-1:0];
      if (write_hit(REG_LANE_ENABLE)) cfg_q.lane_enable <= w_data_q[NUM_LANES-1:0];
      if (write_hit(REG_LOCK_CFG)) begin
        cfg_q.lock_good <= w_data_q[7:0];
        cfg_q.lock_bad  <= w_data_q[15:8];
      end
      if (write_hit(REG_DEFAULT_DECISION)) begin
        cfg_q.default_trig   <= w_data_q[NUM_TRIG-1:0];
        cfg_q.default_accept <= w_data_q[NUM_TRIG];
      end
      if (write_hit(REG_CASCADE_CFG)) begin
        cfg_q.casc_ignore <= w_data_q[0];
        cfg_q.casc_wait   <= w_data_q[7:4];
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
      if (wr_local && is_trig_addr(aw_addr_q)) begin
        unique case (aw_addr_q[3:2])
          2'd0: begin
            menu_q[aw_addr_q[6:4]].enable    <= w_data_q[0];
            menu_q[aw_addr_q[6:4]].class_sel <= w_data_q[2:1];
            menu_q[aw_addr_q[6:4]].source    <= w_data_q[3];
            menu_q[aw_addr_q[6:4]].veto_mask <= w_data_q[11:8];
          end
          2'd1: menu_q[aw_addr_q[6:4]].thresh <= w_data_q[15:0];
          default: menu_q[aw_addr_q[6:4]].prescale <= w_data_q[PRESCALE_W-1:0];
        endcase
      end
      menu_commit_q <= write_hit(REG_MENU_COMMIT) && w_data_q[0] && !csr.menu_pending;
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

    irq_status_d = irq_status_q;
    if (write_hit(REG_IRQ_STATUS)) irq_status_d = irq_status_q & ~w_data_q[NUM_IRQ-1:0];
    irq_status_d = irq_status_d | irq_event;

    irq_enable_d = irq_enable_q;
    if (write_hit(REG_IRQ_ENABLE)) irq_enable_d = w_data_q[NUM_IRQ-1:0];

    err_event = {model_request.swap_cancelled, model_request.shadow_write_refused, refused_event};
    err_sticky_d = err_sticky_q;
    if (write_hit(REG_ERR_STICKY)) err_sticky_d = err_sticky_q & ~w_data_q[2:0];
    err_sticky_d = err_sticky_d | err_event;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      err_sticky_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      err_sticky_q <= err_sticky_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Error counters
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sbe_count_q     <= '0;
      dbe_count_q     <= '0;
      missing_count_q <= '0;
      marker_count_q  <= '0;
      cascade_count_q <= '0;
    end else begin
      sbe_count_q <= count_next(sbe_count_q, csr.model_sbe, write_hit(REG_SBE_COUNT));
      dbe_count_q <= count_next(dbe_count_q, csr.model_dbe, write_hit(REG_DBE_COUNT));
      missing_count_q <= count_next(missing_count_q, csr.missing, write_hit(REG_MISSING_COUNT));
      marker_count_q <= count_next(marker_count_q, csr.marker_error, write_hit(REG_MARKER_ERRORS));
      cascade_count_q <= count_next(
          cascade_count_q, csr.cascade_error, write_hit(REG_CASCADE_ERRORS)
      );
    end
  end

  assign lane_event[LANE_ERR_CRC] = csr.lane_crc;
  assign lane_event[LANE_ERR_LENGTH] = csr.lane_length;
  assign lane_event[LANE_ERR_TIMING] = csr.lane_timing;
  assign lane_event[LANE_ERR_XID] = csr.lane_xid;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar kind = 0; kind < NUM_LANE_ERR_KINDS; kind++) begin : g_kind
      localparam logic [AXI_ADDR_W-1:0] Addr = REG_LANE_ERR + AXI_ADDR_W'(16 * lane + 4 * kind);
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          lane_count_q[lane][kind] <= '0;
        end else begin
          lane_count_q[lane][kind] <=
              count_next(lane_count_q[lane][kind], lane_event[kind][lane], write_hit(Addr));
        end
      end
    end
  end

endmodule
