// Top-level testbench of the standalone block
module tb_top;
  import ashl_pkg::*;
  import tb_pkg::*;

  logic clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) now_cycle++;

  tb_bdt_if bus (.clk_i(clk));

  ashl_bdt_top dut (
      .clk_i (clk),
      .veto_i(bus.veto_i),
      `include "tb_bdt_ports.svh"
  );

  tb_env env;

  initial begin
    bus.rst_ni = 1'b0;
    env = new(bus, open_case());
    if (!env.load()) finish_case();
    env.run_case(bus);
  end

endmodule
