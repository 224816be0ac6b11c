// Classes and helpers of the track trigger testbench
package tb_trk_pkg;

  // Cycle arithmetic mixes int and longint throughout and is exact either way
  /* verilator lint_off WIDTHEXPAND */

  `include "tb_shared.svh"

  localparam int NUM_LANES = 16;
  localparam int OUT_LANES = 2;
  localparam int LANE_W = 64;
  localparam int FRAME_WORDS = 11;
  localparam int XID_W = 12;

  // Word 0 of a track frame is within 88 cycles of every lane's last word when L <= 80
  localparam int LATENCY_BOUND = 88;
  localparam int LATENCY_BOUND_MAX_L = 80;

  // Idle cycles between the last frame or traffic line and the final host operations
  localparam int FINAL_GAP = 64;

  // An output frame is measured against lane frames of its crossing ID that ended at most this
  // many cycles earlier, well short of the 45,056 cycles before an ID comes round again
  localparam int LATENCY_WINDOW = 512;

  // Slot of the crossing sequencer
  localparam int SLOT_CYCLES = 11;

  `include "tb_trk_case.svh"
  `include "tb_trk_driver.svh"
  `include "tb_trk_sink.svh"
  `include "tb_trk_host.svh"
  `include "tb_trk_timed.svh"
  `include "tb_trk_irq.svh"
  `include "tb_trk_inject.svh"
  `include "tb_trk_env.svh"

  /* verilator lint_on WIDTHEXPAND */

endpackage
