// Ashland-BDT track trigger top
module ashl_trk_top
  import ashl_pkg::NUM_LANES;
  import ashl_pkg::LANE_W;
  import ashl_pkg::XID_W;
  import ashl_pkg::AXI_ADDR_W;
  import ashl_pkg::AXI_DATA_W;
  import ashl_trk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [    NUM_LANES*LANE_W-1:0]     link_data_i,
    input  logic [           NUM_LANES-1:0]     link_valid_i,
    input  logic [           NUM_LANES-1:0]     link_sof_i,
    input  logic                                marker_i,
    input  logic [               XID_W-1:0]     marker_xid_i,
    output logic [NUM_OUT_LANES*OUT_LANE_W-1:0] trk_data_o,
    output logic [       NUM_OUT_LANES-1:0]     trk_valid_o,
    output logic [       NUM_OUT_LANES-1:0]     trk_sof_o,
    input  logic                                s_axi_awvalid,
    output logic                                s_axi_awready,
    input  logic [          AXI_ADDR_W-1:0]     s_axi_awaddr,
    input  logic [                     2:0]     s_axi_awprot,
    input  logic                                s_axi_wvalid,
    output logic                                s_axi_wready,
    input  logic [          AXI_DATA_W-1:0]     s_axi_wdata,
    input  logic [                     3:0]     s_axi_wstrb,
    output logic                                s_axi_bvalid,
    input  logic                                s_axi_bready,
    output logic [                     1:0]     s_axi_bresp,
    input  logic                                s_axi_arvalid,
    output logic                                s_axi_arready,
    input  logic [          AXI_ADDR_W-1:0]     s_axi_araddr,
    input  logic [                     2:0]     s_axi_arprot,
    output logic                                s_axi_rvalid,
    input  logic                                s_axi_rready,
    output logic [          AXI_DATA_W-1:0]     s_axi_rdata,
    output logic [                     1:0]     s_axi_rresp,
    output logic                                irq_o
);

  ashl_axil_if axi ();

  // AXI protection bits
  logic unused_prot;
  assign unused_prot = ^{s_axi_awprot, s_axi_arprot};

  // AXI4-Lite channels
  ashl_axil_flat u_axil (
      .awvalid_i(s_axi_awvalid),
      .awready_o(s_axi_awready),
      .awaddr_i (s_axi_awaddr),
      .wvalid_i (s_axi_wvalid),
      .wready_o (s_axi_wready),
      .wdata_i  (s_axi_wdata),
      .wstrb_i  (s_axi_wstrb),
      .bvalid_o (s_axi_bvalid),
      .bready_i (s_axi_bready),
      .bresp_o  (s_axi_bresp),
      .arvalid_i(s_axi_arvalid),
      .arready_o(s_axi_arready),
      .araddr_i (s_axi_araddr),
      .rvalid_o (s_axi_rvalid),
      .rready_i (s_axi_rready),
      .rdata_o  (s_axi_rdata),
      .rresp_o  (s_axi_rresp),
      .axi      (axi)
  );

  ashl_trk_core u_core (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_data_i (link_data_i),
      .link_valid_i(link_valid_i),
      .link_sof_i  (link_sof_i),
      .marker_i    (marker_i),
      .marker_xid_i(marker_xid_i),
      .axi         (axi),
      .trk_data_o  (trk_data_o),
      .trk_valid_o (trk_valid_o),
      .trk_sof_o   (trk_sof_o),
      .irq_o       (irq_o)
  );

endmodule
