// Top-level testbench of the track trigger
module tb_trk_top;
  import tb_trk_pkg::*;

  logic clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) now_cycle++;

  tb_trk_if bus (.clk_i(clk));

  ashl_trk_top dut (
      .clk_i        (clk),
      .rst_ni       (bus.rst_ni),
      .link_data_i  (bus.link_data_i),
      .link_valid_i (bus.link_valid_i),
      .link_sof_i   (bus.link_sof_i),
      .marker_i     (bus.marker_i),
      .marker_xid_i (bus.marker_xid_i),
      .s_axi_awvalid(bus.s_axi_awvalid),
      .s_axi_awready(bus.s_axi_awready),
      .s_axi_awaddr (bus.s_axi_awaddr),
      .s_axi_awprot (bus.s_axi_awprot),
      .s_axi_wvalid (bus.s_axi_wvalid),
      .s_axi_wready (bus.s_axi_wready),
      .s_axi_wdata  (bus.s_axi_wdata),
      .s_axi_wstrb  (bus.s_axi_wstrb),
      .s_axi_bvalid (bus.s_axi_bvalid),
      .s_axi_bready (bus.s_axi_bready),
      .s_axi_bresp  (bus.s_axi_bresp),
      .s_axi_arvalid(bus.s_axi_arvalid),
      .s_axi_arready(bus.s_axi_arready),
      .s_axi_araddr (bus.s_axi_araddr),
      .s_axi_arprot (bus.s_axi_arprot),
      .s_axi_rvalid (bus.s_axi_rvalid),
      .s_axi_rready (bus.s_axi_rready),
      .s_axi_rdata  (bus.s_axi_rdata),
      .s_axi_rresp  (bus.s_axi_rresp),
      .irq_o        (bus.irq_o),
      .trk_data_o   (bus.trk_data_o),
      .trk_valid_o  (bus.trk_valid_o),
      .trk_sof_o    (bus.trk_sof_o)
  );

  tb_trk_env env;

  `include "tb_trk_inject_force.svh"

  initial begin
    bus.rst_ni = 1'b0;
    env = new(bus, open_case());
    if (!env.load()) finish_case();
    fork
      inject_defaults(env.inject, env.sink, env.cs.latency);
    join_none
    env.run_case(bus);
  end

endmodule
