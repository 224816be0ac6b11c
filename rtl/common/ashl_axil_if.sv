// AXI4-Lite slave channels
interface ashl_axil_if;
  import ashl_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [           3:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;

  modport master(
      output awvalid, awaddr, wvalid, wdata, wstrb, bready, arvalid, araddr, rready,
      input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp
  );
  modport slave(
      input awvalid, awaddr, wvalid, wdata, wstrb, bready, arvalid, araddr, rready,
      output awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp
  );
  modport mon(
      input awvalid, awaddr, wvalid, wdata, wstrb, bready, arvalid, araddr, rready,
      input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp
  );
endinterface
