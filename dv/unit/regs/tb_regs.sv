// Register block and model store testbench
/* verilator lint_off WIDTHEXPAND */  // checks widen every value to 64 bits
module tb_regs;
  import ashl_pkg::*;

  // One-cycle event strobes
  localparam int unsigned EvLink = 0;
  localparam int unsigned EvLockLost = 1;
  localparam int unsigned EvMarker = 2;
  localparam int unsigned EvSbe = 3;
  localparam int unsigned EvDbe = 4;
  localparam int unsigned EvMissing = 5;
  localparam int unsigned EvCascade = 6;
  localparam int unsigned EvXform = 7;
  localparam int unsigned EvSeqLocked = 8;
  localparam int unsigned EvLaneCrc = 9;
  localparam int unsigned EvLaneXid = 10;
  localparam int unsigned NumEv = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_rst_n;
  logic irq;
  longint unsigned cycle = 0;

  int unsigned passed = 0;
  int unsigned failed = 0;

  ashl_axil_if axi ();
  ashl_csr_if csr ();
  ashl_model_request_if model_request ();
  ashl_reg_request_if reg_request ();
  ashl_bank_if bank ();
  ashl_load_if load ();

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  ashl_regs u_regs (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axi          (axi),
      .csr          (csr),
      .model_request(model_request),
      .reg_request  (reg_request),
      .dp_rst_no    (dp_rst_n),
      .irq_o        (irq)
  );

  ashl_model u_model (
      .clk_i (clk),
      .rst_ni(rst_n),
      .csr   (csr),
      .model_request  (model_request),
      .bank  (bank),
      .load  (load)
  );

  // Stand-ins for the rest of the core

  // Event strobes
  logic [NumEv-1:0] pulse;
  logic [NUM_LANES-1:0] lane_sel;

  assign csr.link_flagged = pulse[EvLink];
  assign csr.lock_lost = pulse[EvLockLost];
  assign csr.marker_error = pulse[EvMarker];
  assign csr.model_sbe = pulse[EvSbe];
  assign csr.model_dbe = pulse[EvDbe];
  assign csr.missing = pulse[EvMissing];
  assign csr.cascade_error = pulse[EvCascade];
  assign csr.xform_flagged = pulse[EvXform];
  assign csr.seq_locked_event = pulse[EvSeqLocked];
  assign csr.lane_crc = pulse[EvLaneCrc] ? lane_sel : '0;
  assign csr.lane_xid = pulse[EvLaneXid] ? lane_sel : '0;
  assign csr.lane_length = '0;
  assign csr.lane_timing = '0;
  assign csr.lane_locked = 16'hA5C3;
  logic [2:0] mon_pulse = '0;

  assign csr.rate_done = mon_pulse[0];
  assign csr.spy_frozen = mon_pulse[1];
  assign csr.pb_done = mon_pulse[2];

  // Monitor page with one register at SPY_TRIG, every other access refused,
  // and the answer after a chosen number of cycles
  logic [AXI_DATA_W-1:0] mon_reg = '0;
  int unsigned mon_delay = 1;
  int unsigned mon_requests = 0;
  bit mon_in_exec = 1'b1;

  initial begin
    reg_request.ack   = 1'b0;
    reg_request.err   = 1'b0;
    reg_request.rdata = '0;
    forever begin
      @(posedge clk);
      if (rst_n && reg_request.req) begin
        automatic logic we = reg_request.we;
        automatic logic [AXI_ADDR_W-1:0] addr = reg_request.addr;
        automatic logic [AXI_DATA_W-1:0] wdata = reg_request.wdata;
        automatic logic known = addr == REG_SPY_TRIG;
        automatic logic [AXI_DATA_W-1:0] rdata = mon_reg;
        mon_requests++;
        mon_in_exec &= u_regs.u_front.state_q inside {3'd2, 3'd3};
        if (known && we) mon_reg <= wdata;
        repeat (mon_delay - 1) @(posedge clk);
        reg_request.ack   <= known;
        reg_request.err   <= !known;
        reg_request.rdata <= known && !we ? rdata : 32'hDEAD_BEEF;
        @(posedge clk);
        reg_request.ack <= 1'b0;
        reg_request.err <= 1'b0;
      end
    end
  end

  // Decision unit menu handshake
  logic menu_pending;
  logic [XID_W-1:0] menu_first_xid;
  int unsigned commit_strobes = 0;
  logic menu_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      menu_pending   <= 1'b0;
      menu_first_xid <= '0;
    end else if (csr.menu_commit) begin
      menu_pending   <= 1'b1;
      commit_strobes <= commit_strobes + 1;
    end else if (menu_take) begin
      menu_pending   <= 1'b0;
      menu_first_xid <= 12'h5A7;
    end
  end

  assign csr.menu_pending   = menu_pending;
  assign csr.menu_first_xid = menu_first_xid;

  // Last acceptance and commit cycles
  longint unsigned aw_cycle = 0;
  longint unsigned w_cycle = 0;
  longint unsigned commit_cycle = 0;

  always @(posedge clk) begin
    if (axi.awvalid && axi.awready) aw_cycle = cycle;
    if (axi.wvalid && axi.wready) w_cycle = cycle;
    if (csr.menu_commit) commit_cycle = cycle;
  end

  // Crossing sequencer stand-in, held in either reset
  logic seq_run;
  logic seq_locked;
  logic [PHASE_W-1:0] phase;
  logic [XID_W-1:0] seq_xid;
  logic [XID_W-1:0] seq_start_xid;
  logic tag_log[4096];
  longint unsigned slot_cycle[4096];

  always_ff @(posedge clk) begin
    if (!rst_n || !dp_rst_n || !seq_run) begin
      seq_locked <= 1'b0;
      phase      <= '0;
      seq_xid    <= seq_start_xid;
    end else if (!seq_locked) begin
      seq_locked <= 1'b1;
      phase      <= '0;
      seq_xid    <= seq_start_xid;
    end else if (phase == PHASE_W'(SLOT_CYCLES - 1)) begin
      phase   <= '0;
      seq_xid <= seq_xid + 1'b1;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign bank.seq_locked = seq_locked;
  assign bank.slot_start = seq_locked && phase == '0;
  assign bank.slot_xid   = seq_xid;
  assign csr.seq_locked  = seq_locked;

  always @(posedge clk) begin
    if (bank.slot_start) begin
      tag_log[bank.slot_xid] = bank.tag;
      slot_cycle[bank.slot_xid] = cycle;
    end
  end

  // Units on the load bus: one memory per bank, written 3 cycles after the strobe
  logic [CHECK_W+PAIR_W-1:0] store[logic [ITEM_ADDR_W:0]];
  int unsigned load_writes = 0;
  logic [LOAD_RD_LAT-2:0] rd_pipe;
  logic [ITEM_ADDR_W:0] rd_key_pipe[LOAD_RD_LAT-1];
  logic [CHECK_W+PAIR_W-1:0] rd_word;
  logic [ITEM_ADDR_W-1:0] rd_item;
  logic [GEN_W-1:0] gen_active;

  always @(posedge clk) begin
    if (load.wr_valid) begin
      automatic logic [ITEM_ADDR_W:0] key = {load.bank, load.addr};
      automatic logic [CHECK_W+PAIR_W-1:0] word = {load.wcheck, load.wdata};
      load_writes++;
      fork
        begin
          repeat (3) @(posedge clk);
          store[key] = word;
        end
      join_none
    end
  end

  // Only the cycle LOAD_RD_LAT after the strobe carries data
  always @(posedge clk) begin
    rd_pipe <= {rd_pipe[LOAD_RD_LAT-3:0], rst_n && load.rd_valid};
    rd_key_pipe[0] <= {load.bank, load.addr};
    for (int i = 1; i < LOAD_RD_LAT - 1; i++) rd_key_pipe[i] <= rd_key_pipe[i-1];
    rd_item <= rd_key_pipe[LOAD_RD_LAT-2][ITEM_ADDR_W-1:0];
    if (rd_pipe[LOAD_RD_LAT-2] && store.exists(rd_key_pipe[LOAD_RD_LAT-2]))
      rd_word <= store[rd_key_pipe[LOAD_RD_LAT-2]];
    else rd_word <= '0;
    if (store.exists({bank.active, ITEM_GENERATION}))
      gen_active <= store[{bank.active, ITEM_GENERATION}][GEN_W-1:0];
    else gen_active <= '0;
  end

  // Spread the items over the five read-back ports as the real units would
  logic to_sort;
  logic to_feat;
  logic to_score;
  logic to_xform;
  logic to_tree;

  assign to_sort = rd_item >= ITEM_OBJ_THRESH && rd_item < ITEM_BASE;
  assign to_feat = rd_item < ITEM_OBJ_THRESH;
  assign to_score = rd_item >= ITEM_BASE && rd_item < ITEM_LOG_NUM;
  assign to_xform = rd_item >= ITEM_LOG_NUM && rd_item < ITEM_ENGINE_BASE;
  assign to_tree = rd_item >= ITEM_ENGINE_BASE;

  assign load.rdata_sort = to_sort ? rd_word[PAIR_W-1:0] : '0;
  assign load.rcheck_sort = to_sort ? rd_word[PAIR_W+:CHECK_W] : '0;
  assign load.rdata_feat = to_feat ? rd_word[PAIR_W-1:0] : '0;
  assign load.rcheck_feat = to_feat ? rd_word[PAIR_W+:CHECK_W] : '0;
  assign load.rdata_score = to_score ? rd_word[PAIR_W-1:0] : '0;
  assign load.rcheck_score = to_score ? rd_word[PAIR_W+:CHECK_W] : '0;
  assign load.rdata_xform = to_xform ? rd_word[PAIR_W-1:0] : '0;
  assign load.rcheck_xform = to_xform ? rd_word[PAIR_W+:CHECK_W] : '0;
  assign load.rdata_tree = to_tree ? rd_word[PAIR_W-1:0] : '0;
  assign load.rcheck_tree = to_tree ? rd_word[PAIR_W+:CHECK_W] : '0;

  assign load.gen_active = gen_active;

  // Checking helpers

  `include "tb_secded_reference.svh"

  task automatic expect_equal(logic [63:0] actual, logic [63:0] expected, string what);
    if (actual === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got 0x%0h, expected 0x%0h (cycle %0d)", what, actual, expected, cycle);
    end
  endtask

  task automatic expect_true(logic condition, string what);
    expect_equal(64'(condition), 64'd1, what);
  endtask

  // Execute-cycle strobes
  logic [NumEv-1:0] exec_pulse = '0;

  task automatic raise_exec_pulse();
    // Encodings 2 and 3 are the write and read execute states of the register block
    expect_true(u_regs.u_front.state_q inside {3'd2, 3'd3}, "strobe lands in the execute cycle");
    pulse = exec_pulse;
    exec_pulse = '0;
    @(negedge clk);
    pulse = '0;
  endtask

  task automatic strobe(int unsigned ev, int unsigned times = 1);
    repeat (times) begin
      pulse[ev] = 1'b1;
      @(negedge clk);
      pulse[ev] = 1'b0;
    end
  endtask

  // AXI4-Lite host
  task automatic on_execute();
    if (exec_pulse != '0) raise_exec_pulse();
  endtask

  `include "tb_axil_host.svh"

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Tests

  task automatic test_first_cycle_after_reset();
    logic [1:0] resp;
    // Write presented in the first cycle out of reset
    expect_equal({axi.awready, axi.wready, axi.arready}, 3'b000, "ready low in reset");
    expect_equal({axi.bvalid, axi.rvalid, irq}, 3'b000, "outputs quiet in reset");
    rst_n = 1'b1;
    axi.awvalid = 1'b1;
    axi.awaddr = REG_LANE_ENABLE;
    axi.wvalid = 1'b1;
    axi.wdata = 32'h0000_1234;
    axi.wstrb = 4'hF;
    @(negedge clk);
    while (!(axi.awready && axi.wready)) @(negedge clk);
    @(negedge clk);
    axi.awvalid = 1'b0;
    axi.wvalid  = 1'b0;
    take_b(resp, 0);
    expect_equal(resp, Okay, "first write after reset");
    expect_read(REG_LANE_ENABLE, 32'h0000_1234);
    write(REG_LANE_ENABLE, 32'h0000_FFFF);
  endtask

  task automatic test_reset_values();
    expect_read(REG_ID, BLOCK_ID);
    expect_read(REG_CONFIG, 32'h1040_8B18);
    expect_read(REG_VERSION, 32'h0000_0100);
    expect_read(REG_CTRL, 32'h1);
    expect_read(REG_STATUS, 32'h2);
    expect_read(REG_RX_OFFSET, 32'd8);
    expect_read(REG_LATENCY, 32'd80);
    expect_read(REG_LMIN, 32'd76);
    expect_read(REG_LANE_ENABLE, 32'hFFFF);
    expect_read(REG_LOCK_CFG, 32'h0204);
    expect_read(REG_LANE_LOCKED, 32'hA5C3);
    expect_read(REG_DEFAULT_DECISION, 32'h0);
    expect_read(REG_CASCADE_CFG, 32'h0);
    expect_read(REG_IRQ_STATUS, 32'h0);
    expect_read(REG_IRQ_ENABLE, 32'h0);
    expect_read(REG_ERR_STICKY, 32'h0);
    expect_read(REG_MODEL_ADDR, 32'h0);
    expect_read(REG_MODEL_WDATA_HI, 32'h0);
    expect_read(REG_MODEL_RDATA_HI, 32'h0);
    expect_read(REG_MODEL_INJECT_LO, 32'h0);
    expect_read(REG_MODEL_INJECT_HI, 32'h0);
    expect_read(REG_SWAP_CTRL, 32'h0);
    expect_read(REG_SWAP_STATUS, 32'h0);
    expect_read(REG_SBE_COUNT, 32'h0);
    expect_read(REG_CASCADE_ERRORS, 32'h0);
    expect_read(REG_LANE_ERR + 16'h00FC, 32'h0);
    expect_read(REG_MENU_STATUS, 32'h0);
    expect_read(REG_MENU_COMMIT, 32'h0);
    expect_equal(dp_rst_n, 1'b0, "datapath held after reset");
    expect_equal(csr.soft_reset, 1'b1, "csr soft reset after reset");
    expect_equal(csr.cfg.lock_good, 8'd4, "cfg lock good");
    expect_equal(csr.cfg.lock_bad, 8'd2, "cfg lock bad");
    expect_equal(irq, 1'b0, "irq low after reset");
  endtask

  task automatic test_axi_ordering();
    logic [1:0] resp;
    logic [1:0] read_resp;
    logic [AXI_DATA_W-1:0] data;

    // Channel orders
    write_ext(REG_DEFAULT_DECISION, 32'h0000_0101, 4'hF, 0, 3, 0, resp);
    expect_equal(resp, Okay, "aw before w");
    expect_read(REG_DEFAULT_DECISION, 32'h0000_0101);
    write_ext(REG_DEFAULT_DECISION, 32'h0000_0042, 4'hF, 4, 0, 0, resp);
    expect_equal(resp, Okay, "w before aw");
    expect_read(REG_DEFAULT_DECISION, 32'h0000_0042);
    write_ext(REG_DEFAULT_DECISION, 32'h0000_01FF, 4'hF, 0, 0, 0, resp);
    expect_equal(resp, Okay, "aw with w");
    expect_read(REG_DEFAULT_DECISION, 32'h0000_01FF);
    expect_equal(csr.cfg.default_trig, 8'hFF, "cfg default trig");
    expect_equal(csr.cfg.default_accept, 1'b1, "cfg default accept");

    // Read and write together
    fork
      write_ext(REG_LOCK_CFG, 32'h0000_0306, 4'hF, 0, 0, 0, resp);
      read_ext(REG_LOCK_CFG, 0, data, read_resp);
    join
    expect_equal(resp, Okay, "together write resp");
    expect_equal(read_resp, Okay, "together read resp");
    expect_equal(data, 32'h0306, "write served before read");

    // Read beside a late write
    fork
      write_ext(REG_LOCK_CFG, 32'h0000_0204, 4'hF, 0, 5, 0, resp);
      read_ext(REG_LOCK_CFG, 0, data, read_resp);
    join
    expect_equal(data, 32'h0204, "write with late data served first");

    // Write effect while B is held back
    fork
      write_ext(REG_LANE_ENABLE, 32'h0000_00F0, 4'hF, 0, 0, 6, resp);
      begin
        @(posedge clk iff (axi.awvalid && axi.awready && axi.wvalid && axi.wready));
        @(negedge clk);
        expect_equal(csr.cfg.lane_enable, 16'hFFFF, "lane enable before exec");
        @(negedge clk);
        expect_equal(csr.cfg.lane_enable, 16'h00F0, "lane enable the cycle after exec");
      end
    join
    write(REG_LANE_ENABLE, 32'h0000_FFFF);
  endtask

  task automatic test_backpressure();
    logic [1:0] resp;
    logic [AXI_DATA_W-1:0] data;
    write_ext(REG_IRQ_ENABLE, 32'h0000_0155, 4'hF, 0, 0, 7, resp);
    expect_equal(resp, Okay, "write with late bready");
    read_ext(REG_IRQ_ENABLE, 9, data, resp);
    expect_equal(data, 32'h0155, "read with late rready");
    read_ext(REG_MODEL_ADDR, 5, data, resp);
    expect_equal(resp, Okay, "forwarded read with late rready");
    write(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_refused();
    logic [1:0] resp;
    expect_read(16'h0064, 32'h0, SlvErr);
    expect_read(16'h0012, 32'h0, SlvErr);
    expect_read(16'h020C, 32'h0, SlvErr);
    expect_read(16'h0300, 32'h0, SlvErr);
    expect_equal(mon_requests, 1, "monitor page read forwarded");
    expect_read(REG_ERR_STICKY, 32'h1);
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED);
    write(REG_ERR_STICKY, 32'h1);
    write(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED);
    expect_read(REG_ERR_STICKY, 32'h0);
    expect_read(REG_IRQ_STATUS, 32'h0);

    // Partial strobes
    write_ext(REG_LANE_ENABLE, 32'h0000_0001, 4'h3, 0, 0, 0, resp);
    expect_equal(resp, SlvErr, "wstrb 0x3 refused");
    write_ext(REG_MODEL_ADDR, 32'h0000_0001, 4'h1, 0, 0, 0, resp);
    expect_equal(resp, SlvErr, "wstrb on model window refused");
    expect_read(REG_LANE_ENABLE, 32'hFFFF);
    expect_read(REG_MODEL_ADDR, 32'h0);
    write(16'h0068, 32'h1, SlvErr);
    write(REG_LMIN + 16'h2, 32'h1, SlvErr);
    expect_read(REG_ERR_STICKY, 32'h1);
    write(REG_ERR_STICKY, 32'h7);
    write(REG_IRQ_STATUS, 32'h7FF);

    // Read-only registers
    write(REG_ID, 32'h0);
    write(REG_CONFIG, 32'h0);
    write(REG_VERSION, 32'h0);
    write(REG_LMIN, 32'h0);
    expect_read(REG_ID, BLOCK_ID);
    expect_read(REG_CONFIG, 32'h1040_8B18);
    expect_read(REG_VERSION, 32'h0000_0100);
    expect_read(REG_LMIN, 32'd76);
  endtask

  task automatic test_w1c_and_events();
    // Plain event, then a clear
    strobe(EvMarker);
    wait_cycles(1);
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_MARKER_ERROR);
    write(REG_IRQ_STATUS, 32'h1 << IRQ_MARKER_ERROR);
    expect_read(REG_IRQ_STATUS, 32'h0);

    // Clear and event together
    write(REG_IRQ_ENABLE, 32'h1 << IRQ_LINK_ERROR);
    strobe(EvLink);
    exec_pulse[EvLink] = 1'b1;
    fork
      write(REG_IRQ_STATUS, 32'h1 << IRQ_LINK_ERROR);
      repeat (8) begin
        @(negedge clk);
        expect_true(irq, "irq held through clear and event");
      end
    join
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_LINK_ERROR);
    write(REG_IRQ_ENABLE, 32'h0);

    // Clear beside another event
    exec_pulse[EvXform] = 1'b1;
    write(REG_IRQ_STATUS, 32'h1 << IRQ_LINK_ERROR);
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_XFORM);
    write(REG_IRQ_STATUS, 32'h7FF);

    // One bit per source
    strobe(EvLockLost);
    strobe(EvSbe);
    strobe(EvDbe);
    strobe(EvMissing);
    strobe(EvCascade);
    strobe(EvSeqLocked);
    wait_cycles(1);
    expect_read(REG_IRQ_STATUS,
                (32'h1 << IRQ_LOCK_LOST) | (32'h1 << IRQ_MODEL_SBE)
                | (32'h1 << IRQ_MODEL_DBE) | (32'h1 << IRQ_MISSING)
                | (32'h1 << IRQ_CASCADE_ERROR) | (32'h1 << IRQ_SEQ_LOCKED));

    // Level interrupt
    expect_equal(irq, 1'b0, "irq masked");
    write(REG_IRQ_ENABLE, 32'h1 << IRQ_MISSING);
    expect_equal(irq, 1'b1, "irq enabled source");
    write(REG_IRQ_STATUS, 32'h1 << IRQ_MISSING);
    expect_equal(irq, 1'b0, "irq after clear");
    strobe(EvMissing);
    wait_cycles(1);
    expect_equal(irq, 1'b1, "irq on new event");
    write(REG_IRQ_ENABLE, 32'h0);
    expect_equal(irq, 1'b0, "irq after disable");
    write(REG_IRQ_STATUS, 32'h7FF);
    expect_read(REG_IRQ_STATUS, 32'h0);

  endtask

  task automatic test_counters();
    write(REG_SBE_COUNT, 32'h0);
    write(REG_DBE_COUNT, 32'h0);
    write(REG_MISSING_COUNT, 32'h0);
    write(REG_MARKER_ERRORS, 32'h0);
    write(REG_CASCADE_ERRORS, 32'h0);
    write(REG_IRQ_STATUS, 32'h7FF);

    strobe(EvSbe, 3);
    strobe(EvDbe, 2);
    strobe(EvMissing, 4);
    strobe(EvCascade, 5);
    strobe(EvMarker, 6);
    wait_cycles(1);
    expect_read(REG_SBE_COUNT, 32'd3);
    expect_read(REG_DBE_COUNT, 32'd2);
    expect_read(REG_MISSING_COUNT, 32'd4);
    expect_read(REG_CASCADE_ERRORS, 32'd5);
    expect_read(REG_MARKER_ERRORS, 32'd6);

    // Read during an increment
    exec_pulse[EvSbe] = 1'b1;
    expect_read(REG_SBE_COUNT, 32'd3);
    expect_read(REG_SBE_COUNT, 32'd4);

    // Clear during an increment
    exec_pulse[EvDbe] = 1'b1;
    write(REG_DBE_COUNT, 32'hDEAD);
    expect_read(REG_DBE_COUNT, 32'd1);
    write(REG_DBE_COUNT, 32'h0);
    expect_read(REG_DBE_COUNT, 32'd0);

    // Saturation
    strobe(EvMarker, 65535);
    wait_cycles(1);
    expect_read(REG_MARKER_ERRORS, 32'hFFFF);
    exec_pulse[EvMarker] = 1'b1;
    write(REG_MARKER_ERRORS, 32'h0);
    expect_read(REG_MARKER_ERRORS, 32'd1);

    // Lane counters
    lane_sel = 16'h8020;
    strobe(EvLaneCrc, 2);
    strobe(EvLaneXid, 3);
    wait_cycles(1);
    expect_read(REG_LANE_ERR + 16'(16 * 5 + 4 * LANE_ERR_CRC), 32'd2);
    expect_read(REG_LANE_ERR + 16'(16 * 15 + 4 * LANE_ERR_CRC), 32'd2);
    expect_read(REG_LANE_ERR + 16'(16 * 5 + 4 * LANE_ERR_XID), 32'd3);
    expect_read(REG_LANE_ERR + 16'(16 * 15 + 4 * LANE_ERR_XID), 32'd3);
    expect_read(REG_LANE_ERR + 16'(16 * 4 + 4 * LANE_ERR_CRC), 32'd0);
    expect_read(REG_LANE_ERR + 16'(16 * 5 + 4 * LANE_ERR_LENGTH), 32'd0);
    lane_sel = 16'h0020;
    exec_pulse[EvLaneCrc] = 1'b1;
    write(REG_LANE_ERR + 16'(16 * 5 + 4 * LANE_ERR_CRC), 32'h0);
    expect_read(REG_LANE_ERR + 16'(16 * 5 + 4 * LANE_ERR_CRC), 32'd1);
    expect_read(REG_LANE_ERR + 16'(16 * 15 + 4 * LANE_ERR_CRC), 32'd2);
    write(REG_IRQ_STATUS, 32'h7FF);
  endtask

  task automatic test_soft_reset_registers();
    // Settings in soft reset
    write(REG_RX_OFFSET, 32'd20);
    write(REG_LATENCY, 32'd76);
    write(REG_LATENCY, 32'd176);
    write(REG_CASCADE_CFG, 32'h0000_00A1);
    write(REG_RX_OFFSET, 32'd7, SlvErr);
    write(REG_LATENCY, 32'd75, SlvErr);
    write(REG_LATENCY, 32'd177, SlvErr);
    expect_read(REG_RX_OFFSET, 32'd20);
    expect_read(REG_LATENCY, 32'd176);
    expect_read(REG_CASCADE_CFG, 32'h0000_00A1);
    expect_equal(csr.cfg.rx_offset, 6'd20, "cfg rx offset");
    expect_equal(csr.cfg.latency, 8'd176, "cfg latency");
    expect_equal(csr.cfg.casc_ignore, 1'b1, "cfg cascade ignore");
    expect_equal(csr.cfg.casc_wait, 4'hA, "cfg cascade wait");
    write(REG_CASCADE_CFG, 32'h0);
    write(REG_LATENCY, 32'd80);

    // Settings refused while running
    write(REG_CTRL, 32'h0);
    expect_equal(dp_rst_n, 1'b1, "datapath released");
    expect_equal(csr.soft_reset, 1'b0, "csr soft reset released");
    expect_read(REG_CTRL, 32'h0);
    write(REG_RX_OFFSET, 32'd30, SlvErr);
    write(REG_LATENCY, 32'd90, SlvErr);
    write(REG_CASCADE_CFG, 32'h1, SlvErr);
    expect_read(REG_RX_OFFSET, 32'd20);
    expect_read(REG_LATENCY, 32'd80);
    expect_read(REG_CASCADE_CFG, 32'h0);
    write(REG_ERR_STICKY, 32'h7);
    write(REG_IRQ_STATUS, 32'h7FF);

    // One-cycle soft reset of RELOCK
    fork
      write(REG_CTRL, 32'h2);
      begin
        int unsigned low_cycles = 0;
        repeat (12) begin
          @(negedge clk);
          if (!dp_rst_n) low_cycles++;
        end
        expect_equal(low_cycles, 1, "relock length");
      end
    join
    expect_read(REG_CTRL, 32'h0);

    // Soft reset again, with a timed clearing write
    write(REG_CTRL, 32'h1);
    expect_equal(dp_rst_n, 1'b0, "datapath held");
    expect_read(REG_STATUS, 32'h2);
    write(REG_RX_OFFSET, 32'd8);
  endtask

  task automatic test_menu();
    logic [1:0] resp;
    write(REG_TRIG + 16'h0030, 32'h0000_0B0D);
    write(REG_TRIG + 16'h0034, 32'h0000_8001);
    write(REG_TRIG + 16'h0038, 32'h0000_0180);
    expect_read(REG_TRIG + 16'h0030, 32'h0000_0B0D);
    expect_read(REG_TRIG + 16'h0034, 32'h0000_8001);
    expect_read(REG_TRIG + 16'h0038, 32'h0000_0180);
    expect_equal(csr.menu[3].enable, 1'b1, "menu enable");
    expect_equal(csr.menu[3].class_sel, 2'd2, "menu class");
    expect_equal(csr.menu[3].source, 1'b1, "menu source");
    expect_equal(csr.menu[3].veto_mask, 4'hB, "menu veto mask");
    expect_equal(csr.menu[3].thresh, 16'h8001, "menu threshold");
    expect_equal(csr.menu[3].prescale, 16'h0180, "menu prescale");
    expect_equal(csr.menu[2], '0, "other menu bits untouched");

    write(REG_MENU_COMMIT, 32'h0);
    expect_equal(commit_strobes, 0, "commit of 0 ignored");
    write_ext(REG_MENU_COMMIT, 32'h1, 4'hF, 0, 3, 0, resp);
    expect_equal(resp, Okay, "commit resp");
    expect_equal(commit_strobes, 1, "commit strobe");

    // Menu commit timing
    expect_equal(commit_cycle - w_cycle, 2, "commit strobe two cycles after the data is taken");
    expect_true(aw_cycle < w_cycle, "commit address taken before its data");
    expect_read(REG_MENU_STATUS, 32'h1);
    write(REG_TRIG + 16'h0074, 32'h1234, SlvErr);
    expect_read(REG_TRIG + 16'h0074, 32'h0);
    write(REG_MENU_COMMIT, 32'h1);
    expect_equal(commit_strobes, 1, "commit while pending has no effect");

    @(negedge clk);
    menu_take = 1'b1;
    @(negedge clk);
    menu_take = 1'b0;
    expect_read(REG_MENU_STATUS, 32'h05A7_0000);
    write(REG_TRIG + 16'h0074, 32'h1234);
    expect_read(REG_TRIG + 16'h0074, 32'h1234);
    write(REG_ERR_STICKY, 32'h7);
    write(REG_IRQ_STATUS, 32'h7FF);
  endtask

  // Model item helpers
  function automatic logic [ITEM_ADDR_W-1:0] engine_item(int unsigned engine, logic [10:0] offset);
    return ITEM_ENGINE_BASE + ITEM_ADDR_W'(ITEM_ENGINE_STRIDE * engine) + ITEM_ADDR_W'(offset);
  endfunction

  task automatic load_item(logic [ITEM_ADDR_W-1:0] addr, logic [PAIR_W-1:0] data);
    write(REG_MODEL_ADDR, 32'(addr));
    write(REG_MODEL_WDATA_HI, 32'(data[PAIR_W-1:32]));
    write(REG_MODEL_DATA, data[31:0]);
  endtask

  task automatic expect_stored(logic bank_sel, logic [ITEM_ADDR_W-1:0] addr,
                               logic [PAIR_W-1:0] data, logic [CHECK_W-1:0] check, string what);
    logic [CHECK_W+PAIR_W-1:0] word = 'x;
    if (store.exists({bank_sel, addr})) word = store[{bank_sel, addr}];
    expect_equal(word, {check, data}, what);
  endtask

  task automatic test_model_load();
    logic [ITEM_ADDR_W-1:0] pair_addr;
    logic [PAIR_W-1:0] pair;
    int unsigned writes_before;
    logic [15:0] bad_items[15] = '{
        16'h008C,
        16'h0097,
        16'h00AF,
        16'h00B0,
        16'h0FFF,
        16'h1001,
        16'h101B,
        16'h102B,
        16'h1056,
        16'h10AC,
        16'h1158,
        16'h12B0,
        16'h1560,
        16'hD000,
        16'hFFFF
    };
    logic [15:0] good_items[11];

    // Narrow item write
    write(REG_MODEL_ADDR, 32'h0000_0005);
    write(REG_MODEL_WDATA_HI, 32'h0000_3FFF);
    write(REG_MODEL_DATA, 32'hCAFE_F00D);
    expect_stored(1'b1, 16'h0005, {14'h0, 32'hCAFE_F00D}, secded_check({14'h0, 32'hCAFE_F00D}, 32),
                  "narrow item stored in shadow bank");
    expect_read(REG_MODEL_ADDR, 32'h0000_0006);
    write(REG_MODEL_DATA, 32'h0000_0011);
    expect_stored(1'b1, 16'h0006, 46'h11, secded_check(46'h11, 32), "auto-increment write");

    // Pair items on every level
    pair = 46'h2ABC_1234_5678;
    pair_addr = engine_item(3, ENG_L2 + 11'd5);
    load_item(pair_addr, pair);
    expect_stored(1'b1, pair_addr, pair, secded_check(pair, PAIR_W), "level 2 pair");
    load_item(engine_item(23, ENG_L5 + 11'd175), ~pair);
    expect_stored(1'b1, engine_item(23, ENG_L5 + 11'd175), ~pair, secded_check(~pair, PAIR_W),
                  "last level 5 pair");
    load_item(engine_item(0, ENG_L1), pair);
    expect_stored(1'b1, engine_item(0, ENG_L1), pair, secded_check(pair, PAIR_W),
                  "first level 1 pair");
    load_item(engine_item(7, ENG_LEAF + 11'd351), pair);
    expect_stored(1'b1, engine_item(7, ENG_LEAF + 11'd351), {14'h0, pair[31:0]}, secded_check(
                  {14'h0, pair[31:0]}, 32), "leaf pair is narrow");

    // Codeword read-back
    write(REG_MODEL_ADDR, 32'(pair_addr));
    expect_read(REG_MODEL_DATA, 32'h1234_5678);
    expect_read(REG_MODEL_RDATA_HI, {9'h0, secded_check(pair, PAIR_W), 2'b00, 14'h2ABC});
    expect_read(REG_MODEL_ADDR, 32'(pair_addr) + 1);
    write(REG_MODEL_ADDR, 32'h0000_0005);
    expect_read(REG_MODEL_DATA, 32'hCAFE_F00D);
    expect_read(REG_MODEL_DATA, 32'h0000_0011);
    expect_read(REG_MODEL_RDATA_HI, {9'h0, secded_check(46'h11, 32), 16'h0});

    // Addresses outside the table
    writes_before = load_writes;
    foreach (bad_items[i]) begin
      write(REG_MODEL_ADDR, 32'(bad_items[i]));
      write(REG_MODEL_DATA, 32'h1, SlvErr);
      expect_read(REG_MODEL_ADDR, 32'(bad_items[i]));
    end
    expect_equal(load_writes, writes_before, "no load for refused items");
    expect_read(REG_ERR_STICKY, 32'h1);
    write(REG_ERR_STICKY, 32'h7);

    // Table edges
    good_items = '{
        16'h0000,
        16'h007F,
        16'h0080,
        16'h008B,
        16'h0090,
        16'h0096,
        16'h00AE,
        engine_item(0, ENG_WINDOWS),
        engine_item(23, ENG_ROOT + 11'd10),
        engine_item(5, ENG_L3 + 11'd43),
        engine_item(5, ENG_L4 + 11'd87)
    };
    write(REG_MODEL_WDATA_HI, 32'h0);
    foreach (good_items[i]) begin
      write(REG_MODEL_ADDR, 32'(good_items[i]));
      write(REG_MODEL_DATA, 32'(good_items[i]));
      expect_stored(1'b1, good_items[i], 46'(good_items[i]), secded_check(46'(good_items[i]), 32),
                    $sformatf("item 0x%04h accepted", good_items[i]));
    end
    write(REG_IRQ_STATUS, 32'h7FF);

    // Active bank generation, loaded behind the testbench's back
    store[{1'b0, ITEM_GENERATION}] = {secded_check(46'h77, 32), 46'h77};
    expect_read(REG_GEN_ACTIVE, 32'h77);
  endtask

  task automatic test_injection();
    logic [PAIR_W-1:0] pair;
    logic [ITEM_ADDR_W-1:0] addr;
    pair = 46'h0155_AAAA_5555;
    addr = engine_item(9, ENG_L4 + 11'd3);

    write(REG_MODEL_INJECT_LO, 32'h8000_0008);
    write(REG_MODEL_INJECT_HI, 32'h0044_2001);
    expect_read(REG_MODEL_INJECT_LO, 32'h8000_0008);
    expect_read(REG_MODEL_INJECT_HI, 32'h0044_2001);
    load_item(addr, pair);
    expect_stored(1'b1, addr, pair ^ {14'h2001, 32'h8000_0008}, secded_check(pair, PAIR_W) ^ 7'h44,
                  "injected pair");
    expect_read(REG_MODEL_INJECT_LO, 32'h0);
    expect_read(REG_MODEL_INJECT_HI, 32'h0);

    // Masks cleared after use
    load_item(addr + 1, pair);
    expect_stored(1'b1, addr + 1, pair, secded_check(pair, PAIR_W), "write after injection");

    // Narrow item masks
    write(REG_MODEL_INJECT_LO, 32'h0000_0003);
    write(REG_MODEL_INJECT_HI, 32'h0001_3FFF);
    load_item(16'h0084, {14'h0, 32'h0000_1000});
    expect_stored(1'b1, 16'h0084, {14'h0, 32'h0000_1003}, secded_check({14'h0, 32'h1000}, 32
                  ) ^ 7'h01, "injected narrow item");

    // Masks kept by a refusal
    write(REG_MODEL_INJECT_LO, 32'h0000_0100);
    write(REG_MODEL_ADDR, 32'h0000_008C);
    write(REG_MODEL_DATA, 32'h0, SlvErr);
    expect_read(REG_MODEL_INJECT_LO, 32'h0000_0100);
    load_item(16'h0085, 46'h0);
    expect_stored(1'b1, 16'h0085, 46'h100, secded_check(46'h0, 32), "mask kept over refused write");
    write(REG_ERR_STICKY, 32'h7);
    write(REG_IRQ_STATUS, 32'h7FF);
  endtask

  // Arm a swap a given number of slots ahead of the current one
  task automatic arm(int unsigned ahead, logic [1:0] expect_resp, output logic [XID_W-1:0] xid);
    // Stay clear of a slot start so the current ID is stable across the decode
    while (phase != 4'd1) @(negedge clk);
    xid = seq_xid + XID_W'(ahead);
    write(REG_SWAP_CTRL, 32'h4000_0000 | 32'(xid), expect_resp);
  endtask

  task automatic test_swap();
    logic [XID_W-1:0] xid;
    logic [XID_W-1:0] first;
    longint unsigned done_cycle;
    int unsigned writes_before;

    // Sequencer not locked
    write(REG_SWAP_CTRL, 32'h4000_0010, SlvErr);
    expect_read(REG_SWAP_STATUS, 32'h0);
    write(REG_SWAP_CTRL, 32'h0000_0010);
    expect_read(REG_SWAP_STATUS, 32'h0);

    // Stand-in locked near the ID wrap
    seq_start_xid = 12'hFFA;
    write(REG_CTRL, 32'h0);
    seq_run = 1'b1;
    wait_cycles(3);
    expect_read(REG_STATUS, 32'h1);

    // Distance rules
    arm(2, SlvErr, xid);
    arm(3, SlvErr, xid);
    arm(2048, SlvErr, xid);
    arm(4095, SlvErr, xid);
    arm(0, SlvErr, xid);
    expect_read(REG_SWAP_STATUS, 32'h0);
    arm(2047, Okay, xid);
    expect_read(REG_SWAP_STATUS, 32'h1);
    expect_read(REG_SWAP_CTRL, 32'(xid));
    expect_read(REG_STATUS, 32'h5);
    arm(10, SlvErr, first);

    // Shadow write while armed
    writes_before = load_writes;
    write(REG_MODEL_ADDR, 32'h0000_0020);
    write(REG_MODEL_DATA, 32'h1, SlvErr);
    expect_read(REG_MODEL_ADDR, 32'h0000_0020);
    expect_read(REG_SWAP_STATUS, 32'h0);
    expect_read(REG_ERR_STICKY, 32'h3);
    expect_equal(load_writes, writes_before, "refused shadow write not sent");
    write(REG_ERR_STICKY, 32'h7);

    // Reads while armed
    arm(6, Okay, xid);
    expect_read(REG_MODEL_DATA, 32'h0);
    expect_read(REG_SWAP_STATUS, 32'h1);

    // Swap at the armed slot
    while (!(bank.slot_start && bank.slot_xid == xid)) @(negedge clk);
    @(negedge clk);
    expect_equal(tag_log[xid-1'b1], 1'b0, "slot before swap on old bank");
    expect_equal(tag_log[xid], 1'b1, "swap slot on new bank");
    expect_equal(bank.active, 1'b1, "active bank flipped");
    expect_read(REG_SWAP_STATUS, {4'h0, xid, 16'h0006});
    expect_read(REG_STATUS, 32'h19);

    // Model data while draining
    write(REG_MODEL_ADDR, 32'h0000_0005);
    expect_read(REG_MODEL_DATA, 32'h0, SlvErr);
    write(REG_MODEL_DATA, 32'h1, SlvErr);
    expect_read(REG_MODEL_ADDR, 32'h0000_0005);
    expect_read(REG_ERR_STICKY, 32'h3);
    arm(20, SlvErr, first);
    write(REG_ERR_STICKY, 32'h7);
    write(REG_IRQ_STATUS, 32'h7FF);

    // Drain end, 143 cycles after the swap slot
    done_cycle = 0;
    while (!model_request.swap_done) @(negedge clk);
    done_cycle = cycle;
    expect_equal(done_cycle - slot_cycle[xid], 64'(DRAIN_CYCLES), "drain length");
    expect_equal(tag_log[xid+1'b1], 1'b1, "slot after swap on new bank");
    expect_read(REG_SWAP_STATUS, {4'h0, xid, 16'h0004});
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_SWAP_DONE);
    write(REG_IRQ_STATUS, 32'h7FF);

    // Loads reach bank 0
    load_item(16'h0040, 46'h1234);
    expect_stored(1'b0, 16'h0040, 46'h1234, secded_check(46'h1234, 32),
                  "load after swap to bank 0");

    // NOW while running
    write(REG_SWAP_CTRL, 32'h8000_0000, SlvErr);
    expect_read(REG_SWAP_STATUS, {4'h0, xid, 16'h0004});

    // Soft reset while armed
    write(REG_ERR_STICKY, 32'h7);
    arm(100, Okay, first);
    write(REG_CTRL, 32'h1);
    expect_read(REG_SWAP_STATUS, {4'h0, xid, 16'h0004});
    expect_read(REG_ERR_STICKY, 32'h4);
    expect_equal(bank.active, 1'b1, "cancelled swap keeps bank");
    write(REG_ERR_STICKY, 32'h7);
    write(REG_IRQ_STATUS, 32'h7FF);

    // NOW in soft reset
    write(REG_SWAP_CTRL, 32'hC000_0000, SlvErr);
    write(REG_SWAP_CTRL, 32'h8000_0000);
    expect_read(REG_SWAP_STATUS, {4'h0, xid, 16'h0000});
    expect_equal(bank.active, 1'b0, "now swap");
    write(REG_SWAP_CTRL, 32'h4000_0100, SlvErr);
    write(REG_ERR_STICKY, 32'h7);
    write(REG_IRQ_STATUS, 32'h7FF);

    // Soft reset while draining
    seq_start_xid = 12'h300;
    write(REG_CTRL, 32'h0);
    wait_cycles(3);
    arm(6, Okay, xid);
    while (!(bank.slot_start && bank.slot_xid == xid)) @(negedge clk);
    wait_cycles(20);
    expect_read(REG_SWAP_STATUS, {4'h0, xid, 16'h0006});
    write(REG_CTRL, 32'h1);
    expect_read(REG_SWAP_STATUS, {4'h0, xid, 16'h0004});
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_SWAP_DONE);
    expect_read(REG_ERR_STICKY, 32'h0);
    write(REG_IRQ_STATUS, 32'h7FF);
  endtask

  task automatic test_soft_reset_load();
    // Load write across a soft reset
    logic shadow;
    shadow = !bank.active;
    write(REG_CTRL, 32'h0);
    write(REG_MODEL_ADDR, 32'h0000_0050);
    fork
      write(REG_MODEL_DATA, 32'h0BAD_CAFE);
      begin
        while (!load.wr_valid) @(negedge clk);
        force csr.soft_reset = 1'b1;
      end
    join
    release csr.soft_reset;
    expect_stored(shadow, 16'h0050, 46'h0BAD_CAFE, secded_check(46'h0BAD_CAFE, 32),
                  "load across soft reset");
    write(REG_CTRL, 32'h1);
  endtask

  // Monitor pages, forwarded in the execute cycle, written at its end and
  // answered whenever the monitor is ready, with refusals counted as usual
  task automatic test_monitor_page();
    int unsigned requests;
    requests = mon_requests;
    mon_in_exec = 1'b1;
    for (int unsigned delay = 1; delay <= 4; delay++) begin
      mon_delay = delay;
      write(REG_SPY_TRIG, 32'h0123_0000 + delay);
      expect_equal(mon_reg, 32'h0123_0000 + delay, "monitor register written");
      expect_read(REG_SPY_TRIG, 32'h0123_0000 + delay);
    end
    mon_delay = 1;
    fork
      write(REG_SPY_TRIG, 32'h0000_0ABC);
      begin
        while (!(axi.awvalid && axi.awready)) @(negedge clk);
        @(negedge clk);
        expect_equal(mon_reg, 32'h0123_0004, "monitor register before exec");
        @(negedge clk);
        expect_equal(mon_reg, 32'h0000_0ABC, "monitor register the cycle after exec");
      end
    join
    expect_true(mon_in_exec, "monitor requests in the execute cycle");
    expect_equal(mon_requests - requests, 9, "one request per monitor access");
    write(REG_SPY_TRIG + 16'h0004, 32'h1, SlvErr);
    expect_read(REG_PB_DATA_HI, 32'h0, SlvErr);
    expect_read(REG_ERR_STICKY, 32'h1);
    write(REG_ERR_STICKY, 32'h1);
    write(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED);
    requests = mon_requests;
    expect_read(16'h0402, 32'h0, SlvErr);
    write_ext(REG_SPY_TRIG, 32'h5, 4'h7, 0, 0, 0, resp_unused);
    expect_read(16'h0600, 32'h0, SlvErr);
    expect_read(16'h02FC, 32'h0, SlvErr);
    expect_equal(mon_requests, requests, "misaligned, partial and outside accesses not forwarded");
    expect_equal(mon_reg, 32'h0000_0ABC, "partial write changes nothing");
    write(REG_ERR_STICKY, 32'h1);
    write(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED);

    // Monitor interrupt sources
    for (int unsigned source = 0; source < 3; source++) begin
      @(negedge clk);
      mon_pulse[source] = 1'b1;
      @(negedge clk);
      mon_pulse[source] = 1'b0;
      expect_read(REG_IRQ_STATUS, 32'h1 << (IRQ_RATE_DONE + source));
      write(REG_IRQ_STATUS, 32'h1 << (IRQ_RATE_DONE + source));
    end
    expect_read(REG_IRQ_STATUS, 32'h0);
  endtask

  logic [1:0] resp_unused;


  initial begin
    axi_idle();
    pulse = '0;
    lane_sel = '0;
    menu_take = 1'b0;
    seq_run = 1'b0;
    seq_start_xid = '0;
    repeat (5) @(negedge clk);

    test_first_cycle_after_reset();
    test_reset_values();
    test_axi_ordering();
    test_backpressure();
    test_refused();
    test_monitor_page();
    test_w1c_and_events();
    test_counters();
    test_soft_reset_registers();
    test_menu();
    test_model_load();
    test_injection();
    test_swap();
    test_soft_reset_load();

    wait_cycles(5);
    $display("regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register block test failed");
    $finish;
  end

  initial begin
    #2_000_000;
    $display("regs: %0d passed, %0d failed (timeout)", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
