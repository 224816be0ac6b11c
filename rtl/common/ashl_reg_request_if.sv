// Register page request to a unit that owns registers
interface ashl_reg_request_if;
  import ashl_pkg::*;

  logic                  req;
  logic                  we;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] wdata;
  logic                  ack;
  logic                  err;
  logic [AXI_DATA_W-1:0] rdata;

  modport master(output req, we, addr, wdata, input ack, err, rdata);
  modport slave(input req, we, addr, wdata, output ack, err, rdata);
  modport mon(input req, we, addr, wdata, ack, err, rdata);
endinterface
