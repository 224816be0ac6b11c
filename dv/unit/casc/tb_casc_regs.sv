// Registers of the cascade build, driven over AXI4-Lite
module tb_casc_regs
  import ashl_pkg::*;
(
    input  logic clk_i,
    output bit   done_o,
    output int   passed_o,
    output int   failed_o
);

  logic clk;
  logic rst_n;
  logic dp_rst_n;
  logic irq;
  logic cascade_event;

  ashl_axil_if axi ();
  ashl_csr_if csr ();
  ashl_model_request_if model_request ();
  ashl_reg_request_if reg_request ();

  assign clk = clk_i;

  ashl_regs #(
      .CASCADE(1'b1)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .axi          (axi),
      .csr          (csr),
      .model_request(model_request),
      .reg_request  (reg_request),
      .dp_rst_no    (dp_rst_n),
      .irq_o        (irq)
  );

  // Stand-ins for the rest of the core
  assign csr.lane_crc = '0;
  assign csr.lane_length = '0;
  assign csr.lane_timing = '0;
  assign csr.lane_xid = '0;
  assign csr.marker_error = 1'b0;
  assign csr.lock_lost = 1'b0;
  assign csr.seq_locked_event = 1'b0;
  assign csr.seq_locked = 1'b0;
  assign csr.lane_locked = '0;
  assign csr.menu_pending = 1'b0;
  assign csr.menu_first_xid = '0;
  assign csr.link_flagged = 1'b0;
  assign csr.model_sbe = 1'b0;
  assign csr.model_dbe = 1'b0;
  assign csr.missing = 1'b0;
  assign csr.xform_flagged = 1'b0;
  assign csr.cascade_error = cascade_event;
  assign csr.rate_done = 1'b0;
  assign csr.spy_frozen = 1'b0;
  assign csr.pb_done = 1'b0;
  assign model_request.ack = 1'b0;
  assign model_request.err = 1'b0;
  assign model_request.rdata = '0;
  assign model_request.swap_armed = 1'b0;
  assign model_request.swap_draining = 1'b0;
  assign model_request.swap_done = 1'b0;
  assign model_request.shadow_write_refused = 1'b0;
  assign model_request.swap_cancelled = 1'b0;

  // The monitor pages answer every request with a refusal one cycle later
  always_ff @(posedge clk_i) begin
    reg_request.ack <= rst_n && reg_request.req && !reg_request.ack;
    reg_request.err <= rst_n && reg_request.req && !reg_request.ack;
  end
  assign reg_request.rdata = '0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed_o++;
    end else begin
      failed_o++;
      $display("FAIL registers: %s", what);
    end
  endfunction

  task automatic expect_equal(logic [63:0] actual, logic [63:0] expected, string what);
    check(actual === expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
  endtask

  // Nothing is raised in the cycle a transaction executes
  task automatic on_execute();
  endtask

  `include "tb_axil_host.svh"

  initial begin
    logic [AXI_DATA_W-1:0] data;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    rst_n = 1'b0;
    cascade_event = 1'b0;
    axi_idle();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    repeat (2) @(negedge clk_i);

    // Identity and intrinsic latency
    expect_read(REG_ID, BLOCK_ID);
    read(REG_CONFIG, data);
    check(data[12] == 1'b1, "CONFIG.variant reads 1");
    expect_read(REG_CONFIG, 32'h1040_9B18);
    expect_read(REG_VERSION, 32'h0000_0100);
    expect_read(REG_LMIN, 32'd78);
    expect_read(REG_LATENCY, 32'd80);

    // LMIN against the wait point
    write(REG_CASCADE_CFG, 32'h21, Okay);
    expect_read(REG_CASCADE_CFG, 32'h21);
    expect_read(REG_LMIN, 32'd80);
    check(csr.cfg.casc_wait == 4'd2 && csr.cfg.casc_ignore, "wait point and IGNORE reach the core");
    write(REG_CASCADE_CFG, 32'h30, SlvErr);
    expect_read(REG_CASCADE_CFG, 32'h21);
    write(REG_LATENCY, 32'd79, SlvErr);
    write(REG_LATENCY, 32'd93, Okay);
    write(REG_CASCADE_CFG, 32'hF0, Okay);
    expect_read(REG_LMIN, 32'd93);
    write(REG_LATENCY, 32'd92, SlvErr);
    write(REG_LATENCY, 32'd176, Okay);
    write(REG_LATENCY, 32'd177, SlvErr);
    write(REG_CASCADE_CFG, 32'h00, Okay);
    write(REG_LATENCY, 32'd78, Okay);
    write(REG_LATENCY, 32'd77, SlvErr);
    expect_read(REG_LATENCY, 32'd78);

    // Settings while running
    write(REG_CTRL, 32'h0, Okay);
    write(REG_CASCADE_CFG, 32'h00, SlvErr);
    write(REG_LATENCY, 32'd100, SlvErr);
    expect_read(REG_LATENCY, 32'd78);

    // No menu or default decision
    write(REG_ERR_STICKY, 32'h7, Okay);
    for (int b = 0; b < NUM_TRIG; b += 7) begin
      for (int k = 0; k < 3; k++) begin
        write(REG_TRIG + AXI_ADDR_W'(16 * b + 4 * k), 32'h1, SlvErr);
        expect_read(REG_TRIG + AXI_ADDR_W'(16 * b + 4 * k), '0, SlvErr);
      end
    end
    write(REG_MENU_COMMIT, 32'h1, SlvErr);
    expect_read(REG_MENU_COMMIT, '0, SlvErr);
    write(REG_MENU_STATUS, 32'h0, SlvErr);
    expect_read(REG_MENU_STATUS, '0, SlvErr);
    write(REG_DEFAULT_DECISION, 32'h1FF, SlvErr);
    expect_read(REG_DEFAULT_DECISION, '0, SlvErr);
    check(csr.cfg.default_trig == '0 && !csr.cfg.default_accept, "default decision stays zero");
    check(csr.menu == '0, "menu stays zero");
    expect_read(REG_ERR_STICKY, 32'h1);

    // CASCADE_ERRORS and its interrupt
    write(REG_IRQ_STATUS, 32'hFFFF, Okay);
    write(REG_CASCADE_ERRORS, 32'h0, Okay);
    for (int i = 0; i < 3; i++) begin
      cascade_event = 1'b1;
      @(negedge clk_i);
      cascade_event = 1'b0;
      repeat (10) @(negedge clk_i);
    end
    expect_read(REG_CASCADE_ERRORS, 32'd3);
    read(REG_IRQ_STATUS, data);
    check(data[IRQ_CASCADE_ERROR], "CASCADE_ERROR interrupt source set");

    done_o = 1'b1;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{dp_rst_n, irq, model_request.req, model_request.we, model_request.addr, model_request.wdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
