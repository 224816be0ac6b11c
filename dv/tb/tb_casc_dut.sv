// One cascade chip on the testbench's port bundles
module tb_casc_dut (
    input logic clk_i,
    tb_bdt_if bus,
    tb_casc_if casc
);

  ashl_bdt_cascade_top u_chip (
      .clk_i           (clk_i),
      .casc_in_valid_i (casc.in_valid),
      .casc_in_data_i  (casc.in_data),
      .casc_out_valid_o(casc.out_valid),
      .casc_out_data_o (casc.out_data),
      `include "tb_bdt_ports.svh"
  );

endmodule
