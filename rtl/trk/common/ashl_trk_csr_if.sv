// Track settings from the register block
interface ashl_trk_csr_if;
  import ashl_pkg::FLAG_W;
  import ashl_trk_pkg::*;

  logic                    soft_reset;
  logic [       LAT_W-1:0] latency;
  logic [      FLAG_W-1:0] error_mask;

  modport regs(output soft_reset, latency, error_mask);
  modport unit(input soft_reset, latency, error_mask);
endinterface
