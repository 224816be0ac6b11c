// One cascade chip on the testbench's port bundles
module tb_casc_dut (
    input logic clk_i,
    tb_bdt_if bus,
    tb_casc_if casc
);

  ashl_bdt_cascade_top u_chip (
      .clk_i(clk_i),
      .rst_ni(bus.rst_ni),
      .link_data_i(bus.link_data_i),
      .link_valid_i(bus.link_valid_i),
      .link_sof_i(bus.link_sof_i),
      .marker_i(bus.marker_i),
      .marker_xid_i(bus.marker_xid_i),
      .casc_in_valid_i(casc.in_valid),
      .casc_in_data_i(casc.in_data),
      .casc_out_valid_o(casc.out_valid),
      .casc_out_data_o(casc.out_data),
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

endmodule
