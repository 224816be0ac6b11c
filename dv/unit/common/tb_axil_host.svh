// AXI4-Lite host of the register block benches

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  task automatic axi_idle();
    axi.awvalid = 1'b0;
    axi.awaddr  = '0;
    axi.wvalid  = 1'b0;
    axi.wdata   = '0;
    axi.wstrb   = '0;
    axi.bready  = 1'b0;
    axi.arvalid = 1'b0;
    axi.araddr  = '0;
    axi.rready  = 1'b0;
  endtask

  task automatic send_aw(logic [AXI_ADDR_W-1:0] addr, int unsigned delay);
    repeat (delay) @(negedge clk);
    axi.awvalid = 1'b1;
    axi.awaddr  = addr;
    while (!axi.awready) @(negedge clk);
    @(negedge clk);
    axi.awvalid = 1'b0;
  endtask

  task automatic send_w(logic [AXI_DATA_W-1:0] data, logic [3:0] strb, int unsigned delay);
    repeat (delay) @(negedge clk);
    axi.wvalid = 1'b1;
    axi.wdata  = data;
    axi.wstrb  = strb;
    while (!axi.wready) @(negedge clk);
    @(negedge clk);
    axi.wvalid = 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp, input int unsigned delay);
    while (!axi.bvalid) @(negedge clk);
    repeat (delay) @(negedge clk);
    axi.bready = 1'b1;
    resp = axi.bresp;
    @(negedge clk);
    axi.bready = 1'b0;
  endtask

  task automatic take_r(output logic [AXI_DATA_W-1:0] data, output logic [1:0] resp,
                        input int unsigned delay);
    while (!axi.rvalid) @(negedge clk);
    repeat (delay) @(negedge clk);
    axi.rready = 1'b1;
    data = axi.rdata;
    resp = axi.rresp;
    @(negedge clk);
    axi.rready = 1'b0;
  endtask

  // Write with chosen channel delays
  task automatic write_ext(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data,
                           input logic [3:0] strb, input int unsigned aw_delay,
                           input int unsigned w_delay, input int unsigned b_delay,
                           output logic [1:0] resp);
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
    join

    // on_execute is the bench's own hook, called one cycle after the hand-over
    on_execute();
    take_b(resp, b_delay);
  endtask

  task automatic write(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data,
                       logic [1:0] expect_resp = Okay);
    logic [1:0] resp;
    write_ext(addr, data, 4'hF, 0, 0, 0, resp);
    expect_equal(resp, expect_resp, $sformatf("write 0x%04h resp", addr));
  endtask

  task automatic read_ext(input logic [AXI_ADDR_W-1:0] addr, input int unsigned r_delay,
                          output logic [AXI_DATA_W-1:0] data, output logic [1:0] resp);
    axi.arvalid = 1'b1;
    axi.araddr  = addr;
    while (!axi.arready) @(negedge clk);
    @(negedge clk);
    axi.arvalid = 1'b0;
    on_execute();
    take_r(data, resp, r_delay);
  endtask

  task automatic read(input logic [AXI_ADDR_W-1:0] addr, output logic [AXI_DATA_W-1:0] data);
    logic [1:0] resp;
    read_ext(addr, 0, data, resp);
    expect_equal(resp, Okay, $sformatf("read 0x%04h resp", addr));
  endtask

  task automatic expect_read(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] expected,
                             logic [1:0] expect_resp = Okay);
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    read_ext(addr, 0, data, resp);
    expect_equal(resp, expect_resp, $sformatf("read 0x%04h resp", addr));
    expect_equal(data, expected, $sformatf("read 0x%04h data", addr));
  endtask
