// Flat AXI4-Lite slave ports onto the register bus
module ashl_axil_flat
  import ashl_pkg::*;
(
    input  logic                                awvalid_i,
    output logic                                awready_o,
    input  logic               [AXI_ADDR_W-1:0] awaddr_i,
    input  logic                                wvalid_i,
    output logic                                wready_o,
    input  logic               [AXI_DATA_W-1:0] wdata_i,
    input  logic               [           3:0] wstrb_i,
    output logic                                bvalid_o,
    input  logic                                bready_i,
    output logic               [           1:0] bresp_o,
    input  logic                                arvalid_i,
    output logic                                arready_o,
    input  logic               [AXI_ADDR_W-1:0] araddr_i,
    output logic                                rvalid_o,
    input  logic                                rready_i,
    output logic               [AXI_DATA_W-1:0] rdata_o,
    output logic               [           1:0] rresp_o,
           ashl_axil_if.master                  axi
);

  // Requests
  assign axi.awvalid = awvalid_i;
  assign axi.awaddr = awaddr_i;
  assign axi.wvalid = wvalid_i;
  assign axi.wdata = wdata_i;
  assign axi.wstrb = wstrb_i;
  assign axi.bready = bready_i;
  assign axi.arvalid = arvalid_i;
  assign axi.araddr = araddr_i;
  assign axi.rready = rready_i;

  // Responses
  assign awready_o = axi.awready;
  assign wready_o = axi.wready;
  assign bvalid_o = axi.bvalid;
  assign bresp_o = axi.bresp;
  assign arready_o = axi.arready;
  assign rvalid_o = axi.rvalid;
  assign rdata_o = axi.rdata;
  assign rresp_o = axi.rresp;

endmodule
