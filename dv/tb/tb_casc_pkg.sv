// Testbench classes of the cascade top, on top of the standalone ones
package tb_casc_pkg;
  import ashl_pkg::*;
  import tb_pkg::*;

  /* verilator lint_off WIDTHEXPAND */

  localparam int unsigned CASC_SUM_W = 26;
  localparam int unsigned CASC_STAGES_MAX = 16;

  `include "tb_casc_beats.svh"
  `include "tb_casc_bfm.svh"
  `include "tb_casc_checker.svh"
  `include "tb_casc_host.svh"
  `include "tb_casc_env.svh"

  /* verilator lint_on WIDTHEXPAND */

endpackage
