// Top-level testbench of the cascade top: two chips back to back, or one chip and a partner model
module tb_casc_top;
  import ashl_pkg::*;
  import tb_pkg::*;
  import tb_casc_pkg::*;

  logic clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) now_cycle++;

  // Chip b gets no clock when chip a faces the partner model
  bit   pair = 1'b1;
  logic clk_b;
  assign clk_b = clk & pair;

  tb_bdt_if bus_a (.clk_i(clk));
  tb_bdt_if bus_b (.clk_i(clk));
  tb_casc_if casc_a (.clk_i(clk));
  tb_casc_if casc_b (.clk_i(clk));
  tb_casc_if casc_partner (.clk_i(clk));

  // Both chips see the same links and marker
  assign bus_b.link_data_i  = bus_a.link_data_i;
  assign bus_b.link_valid_i = bus_a.link_valid_i;
  assign bus_b.link_sof_i   = bus_a.link_sof_i;
  assign bus_b.marker_i     = bus_a.marker_i;
  assign bus_b.marker_xid_i = bus_a.marker_xid_i;

  // Register stages between the chips
  int                stages_ab = 0;
  int                stages_ba = 0;
  logic              valid_ab      [1:CASC_STAGES_MAX];
  logic [CASC_W-1:0] data_ab       [1:CASC_STAGES_MAX];
  logic              valid_ba      [1:CASC_STAGES_MAX];
  logic [CASC_W-1:0] data_ba       [1:CASC_STAGES_MAX];

  initial
    for (int i = 1; i <= CASC_STAGES_MAX; i++) begin
      valid_ab[i] = 1'b0;
      data_ab[i]  = '0;
      valid_ba[i] = 1'b0;
      data_ba[i]  = '0;
    end

  always @(posedge clk) begin
    for (int i = CASC_STAGES_MAX; i >= 2; i--) begin
      valid_ab[i] <= valid_ab[i-1];
      data_ab[i]  <= data_ab[i-1];
      valid_ba[i] <= valid_ba[i-1];
      data_ba[i]  <= data_ba[i-1];
    end
    valid_ab[1] <= casc_a.out_valid;
    data_ab[1]  <= casc_a.out_data;
    valid_ba[1] <= casc_b.out_valid;
    data_ba[1]  <= casc_b.out_data;
  end

  assign casc_b.in_valid = (stages_ab == 0) ? casc_a.out_valid : valid_ab[stages_ab];
  assign casc_b.in_data = (stages_ab == 0) ? casc_a.out_data : data_ab[stages_ab];
  assign casc_a.in_valid = !pair ? casc_partner.in_valid :
      (stages_ba == 0) ? casc_b.out_valid : valid_ba[stages_ba];
  assign casc_a.in_data = !pair ? casc_partner.in_data :
      (stages_ba == 0) ? casc_b.out_data : data_ba[stages_ba];

  ashl_bdt_cascade_top chip_a (
      .clk_i(clk),
      .rst_ni(bus_a.rst_ni),
      .link_data_i(bus_a.link_data_i),
      .link_valid_i(bus_a.link_valid_i),
      .link_sof_i(bus_a.link_sof_i),
      .marker_i(bus_a.marker_i),
      .marker_xid_i(bus_a.marker_xid_i),
      .casc_in_valid_i(casc_a.in_valid),
      .casc_in_data_i(casc_a.in_data),
      .casc_out_valid_o(casc_a.out_valid),
      .casc_out_data_o(casc_a.out_data),
      .dec_valid_o(bus_a.dec_valid_o),
      .dec_word_o(bus_a.dec_word_o),
      .mon_valid_o(bus_a.mon_valid_o),
      .mon_sop_o(bus_a.mon_sop_o),
      .mon_data_o(bus_a.mon_data_o),
      .s_axi_awvalid(bus_a.s_axi_awvalid),
      .s_axi_awready(bus_a.s_axi_awready),
      .s_axi_awaddr(bus_a.s_axi_awaddr),
      .s_axi_awprot(bus_a.s_axi_awprot),
      .s_axi_wvalid(bus_a.s_axi_wvalid),
      .s_axi_wready(bus_a.s_axi_wready),
      .s_axi_wdata(bus_a.s_axi_wdata),
      .s_axi_wstrb(bus_a.s_axi_wstrb),
      .s_axi_bvalid(bus_a.s_axi_bvalid),
      .s_axi_bready(bus_a.s_axi_bready),
      .s_axi_bresp(bus_a.s_axi_bresp),
      .s_axi_arvalid(bus_a.s_axi_arvalid),
      .s_axi_arready(bus_a.s_axi_arready),
      .s_axi_araddr(bus_a.s_axi_araddr),
      .s_axi_arprot(bus_a.s_axi_arprot),
      .s_axi_rvalid(bus_a.s_axi_rvalid),
      .s_axi_rready(bus_a.s_axi_rready),
      .s_axi_rdata(bus_a.s_axi_rdata),
      .s_axi_rresp(bus_a.s_axi_rresp),
      .irq_o(bus_a.irq_o)
  );

  ashl_bdt_cascade_top chip_b (
      .clk_i(clk_b),
      .rst_ni(bus_b.rst_ni),
      .link_data_i(bus_b.link_data_i),
      .link_valid_i(bus_b.link_valid_i),
      .link_sof_i(bus_b.link_sof_i),
      .marker_i(bus_b.marker_i),
      .marker_xid_i(bus_b.marker_xid_i),
      .casc_in_valid_i(casc_b.in_valid),
      .casc_in_data_i(casc_b.in_data),
      .casc_out_valid_o(casc_b.out_valid),
      .casc_out_data_o(casc_b.out_data),
      .dec_valid_o(bus_b.dec_valid_o),
      .dec_word_o(bus_b.dec_word_o),
      .mon_valid_o(bus_b.mon_valid_o),
      .mon_sop_o(bus_b.mon_sop_o),
      .mon_data_o(bus_b.mon_data_o),
      .s_axi_awvalid(bus_b.s_axi_awvalid),
      .s_axi_awready(bus_b.s_axi_awready),
      .s_axi_awaddr(bus_b.s_axi_awaddr),
      .s_axi_awprot(bus_b.s_axi_awprot),
      .s_axi_wvalid(bus_b.s_axi_wvalid),
      .s_axi_wready(bus_b.s_axi_wready),
      .s_axi_wdata(bus_b.s_axi_wdata),
      .s_axi_wstrb(bus_b.s_axi_wstrb),
      .s_axi_bvalid(bus_b.s_axi_bvalid),
      .s_axi_bready(bus_b.s_axi_bready),
      .s_axi_bresp(bus_b.s_axi_bresp),
      .s_axi_arvalid(bus_b.s_axi_arvalid),
      .s_axi_arready(bus_b.s_axi_arready),
      .s_axi_araddr(bus_b.s_axi_araddr),
      .s_axi_arprot(bus_b.s_axi_arprot),
      .s_axi_rvalid(bus_b.s_axi_rvalid),
      .s_axi_rready(bus_b.s_axi_rready),
      .s_axi_rdata(bus_b.s_axi_rdata),
      .s_axi_rresp(bus_b.s_axi_rresp),
      .irq_o(bus_b.irq_o)
  );

  tb_casc_env env;
  longint     watchdog_limit = -1;

  initial begin
    string dir;
    int unsigned seed;
    bus_a.rst_ni = 1'b0;
    bus_b.rst_ni = 1'b0;
    casc_partner.in_valid = 1'b0;
    casc_partner.in_data = '0;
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
    env = new(bus_a, bus_b, casc_a, casc_b, casc_partner, dir);
    if (!env.load()) finish_case();
    pair = env.pair;
    stages_ab = env.stages_ab;
    stages_ba = env.stages_ba;
    watchdog_limit = env.cycle_bound();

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
