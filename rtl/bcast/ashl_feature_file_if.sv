// Feature file loads from the broadcast to the engines
interface ashl_feature_file_if #(
    parameter int unsigned ENGINES = ashl_pkg::NUM_ENGINES
);
  import ashl_pkg::*;

  // Beat to the files
  logic                                                      valid;
  logic                                                      beat;
  logic                                                      copy;
  crossing_ctx_t                                             ctx;

  // Rotated beats and entry controls
  logic          [ENGINES-1:0][  FEAT_UNITS-1:0][FEAT_W-1:0] lane_a;
  logic          [ENGINES-1:0][  FEAT_UNITS-1:0][FEAT_W-1:0] lane_b;
  logic          [ENGINES-1:0][NUM_FEATURES-1:0]             wr;
  logic          [ENGINES-1:0][NUM_FEATURES-1:0]             sel_b;
  logic          [ENGINES-1:0][NUM_FEATURES-1:0]             zero;

  // Windows of both banks, corrected
  windows_t      [ENGINES-1:0][             1:0]             windows;

  modport bcast(output valid, beat, copy, ctx, lane_a, lane_b, wr, sel_b, zero, input windows);
  modport tree(input valid, beat, copy, ctx, lane_a, lane_b, wr, sel_b, zero, output windows);
  modport mon(input valid, beat, copy, ctx, lane_a, lane_b, wr, sel_b, zero, windows);
endinterface
