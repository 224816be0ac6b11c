// Top-level testbench of the standalone block
module tb_top;
  import ashl_pkg::*;
  import tb_pkg::*;

  logic clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) now_cycle++;

  tb_bdt_if bus (.clk_i(clk));

  ashl_bdt_top dut (
      .clk_i(clk),
      .rst_ni(bus.rst_ni),
      .link_data_i(bus.link_data_i),
      .link_valid_i(bus.link_valid_i),
      .link_sof_i(bus.link_sof_i),
      .marker_i(bus.marker_i),
      .marker_xid_i(bus.marker_xid_i),
      .veto_i(bus.veto_i),
      .dec_valid_o(bus.dec_valid_o),
      .dec_word_o(bus.dec_word_o),
      .mon_valid_o(bus.mon_valid_o),
      .mon_sop_o(bus.mon_sop_o),
      .mon_data_o(bus.mon_data_o),
      .s_axi_awvalid(bus.s_axi_awvalid),
      .s_axi_awready(bus.s_axi_awready),
      .s_axi_awaddr(bus.s_axi_awaddr),
      .s_axi_awprot(bus.s_axi_awprot),
      .s_axi_wvalid(bus.s_axi_wvalid),
      .s_axi_wready(bus.s_axi_wready),
      .s_axi_wdata(bus.s_axi_wdata),
      .s_axi_wstrb(bus.s_axi_wstrb),
      .s_axi_bvalid(bus.s_axi_bvalid),
      .s_axi_bready(bus.s_axi_bready),
      .s_axi_bresp(bus.s_axi_bresp),
      .s_axi_arvalid(bus.s_axi_arvalid),
      .s_axi_arready(bus.s_axi_arready),
      .s_axi_araddr(bus.s_axi_araddr),
      .s_axi_arprot(bus.s_axi_arprot),
      .s_axi_rvalid(bus.s_axi_rvalid),
      .s_axi_rready(bus.s_axi_rready),
      .s_axi_rdata(bus.s_axi_rdata),
      .s_axi_rresp(bus.s_axi_rresp),
      .irq_o(bus.irq_o)
  );

  tb_env  env;
  longint watchdog_limit = -1;

  initial begin
    string dir;
    int unsigned seed;
    bus.rst_ni = 1'b0;
    seed = 1;

    if (!$value$plusargs("case=%s", dir)) begin
      report_error("no +case=<dir> given");
      finish_case();
    end
    case_name = dir;
    for (int i = dir.len() - 1; i >= 0; i--)
    if (dir.getc(i) == "/" && i < dir.len() - 1) begin
      case_name = dir.substr(i + 1, dir.len() - 1);
      break;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    if (!crc16_self_check()) finish_case();
    env = new(bus, dir);
    if (!env.load()) finish_case();
    watchdog_limit = env.cs.cycle_bound();

    env.run();
    env.finish();
  end

  // Watchdog
  always @(negedge clk) begin
    if (watchdog_limit >= 0 && now_cycle > watchdog_limit) begin
      report_error($sformatf("watchdog: case did not end within %0d cycles", watchdog_limit));
      env.finish();
    end
  end

endmodule
