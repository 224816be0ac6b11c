// Classes and helpers of both top-level testbenches
package tb_pkg;
  import ashl_pkg::*;

  // Cycle arithmetic mixes int and longint throughout and is exact either way
  /* verilator lint_off WIDTHEXPAND */

  `include "tb_shared.svh"

  localparam int unsigned LATENCY_TARGET = 88;
  localparam int unsigned LATENCY_TARGET_MAX_L = 80;

  // Lane fault codes of xings.txt
  localparam int unsigned FAULT_NONE = 0;
  localparam int unsigned FAULT_CRC = 1;
  localparam int unsigned FAULT_MISSING = 2;
  localparam int unsigned FAULT_LATE = 3;
  localparam int unsigned FAULT_EARLY = 4;
  localparam int unsigned FAULT_XID = 5;
  localparam int unsigned FAULT_LENGTH = 6;
  localparam int unsigned FAULT_GARBAGE = 7;
  localparam int unsigned NUM_FAULTS = 8;

  // Marker kinds of xings.txt
  localparam int unsigned MARKER_NORMAL = 0;
  localparam int unsigned MARKER_MISSING = 1;
  localparam int unsigned MARKER_MISTIMED = 2;
  localparam int unsigned MARKER_WRONG_ID = 3;
  localparam int unsigned NUM_MARKER_KINDS = 4;
  localparam int unsigned MISTIMED_PHASE = 5;

  // Register addresses from the case's regs.txt
  logic [AXI_ADDR_W-1:0] register_at[string];

  function automatic logic [AXI_ADDR_W-1:0] reg_addr(string name);
    if (!register_at.exists(name)) begin
      report_error($sformatf("register %s is not in regs.txt", name));
      return '1;
    end
    return register_at[name];
  endfunction

  function automatic string reg_name(logic [AXI_ADDR_W-1:0] addr);
    foreach (register_at[name]) if (register_at[name] == addr) return name;
    return "";
  endfunction

  `include "tb_case.svh"
  `include "tb_cover.svh"
  `include "tb_link_source.svh"
  `include "tb_marker_driver.svh"
  `include "tb_trigger_sink.svh"
  `include "tb_irq_check.svh"
  `include "tb_axi_host.svh"
  `include "tb_env.svh"

  /* verilator lint_on WIDTHEXPAND */

endpackage
