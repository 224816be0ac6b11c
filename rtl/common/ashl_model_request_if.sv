// Model window and swap requests from the register block
interface ashl_model_request_if;
  import ashl_pkg::*;

  logic                  req;
  logic                  we;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] wdata;
  logic                  ack;
  logic                  err;
  logic [AXI_DATA_W-1:0] rdata;

  // Swap status
  logic                  swap_armed;
  logic                  swap_draining;
  logic                  swap_done;
  logic                  shadow_write_refused;
  logic                  swap_cancelled;

  modport regs(
      output req, we, addr, wdata,
      input ack, err, rdata, swap_armed, swap_draining, swap_done, shadow_write_refused,
      input swap_cancelled
  );
  modport store(
      input req, we, addr, wdata,
      output ack, err, rdata, swap_armed, swap_draining, swap_done, shadow_write_refused,
      output swap_cancelled
  );
  modport mon(
      input req, we, addr, wdata, ack, err, rdata, swap_armed, swap_draining, swap_done,
      input shadow_write_refused, swap_cancelled
  );
endinterface
