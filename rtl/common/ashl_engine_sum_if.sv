// Per-engine class sums
interface ashl_engine_sum_if;
  import ashl_pkg::*;

  logic                                                         valid;
  crossing_ctx_t                                                ctx;
  logic          [NUM_ENGINES-1:0][NUM_CLASSES-1:0][ESUM_W-1:0] class_sum;

  modport src(output valid, ctx, class_sum);
  modport snk(input valid, ctx, class_sum);
  modport mon(input valid, ctx, class_sum);
endinterface
