// Partial-score ports of one ashl_bdt_cascade_top as seen from the testbench
interface tb_casc_if (
    input logic clk_i
);
  import ashl_pkg::*;

  logic              in_valid;
  logic [CASC_W-1:0] in_data;
  logic              out_valid;
  logic [CASC_W-1:0] out_data;

endinterface
