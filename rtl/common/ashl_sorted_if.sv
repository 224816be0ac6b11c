// Top objects, sums and counts per type
interface ashl_sorted_if;
  import ashl_pkg::*;

  logic                                       valid;
  crossing_ctx_t                              ctx;
  obj_t          [NUM_TYPES-1:0][  TOP_N-1:0] top;
  logic          [NUM_TYPES-1:0][  SUM_W-1:0] sum;
  logic          [NUM_TYPES-1:0][COUNT_W-1:0] count;

  modport src(output valid, ctx, top, sum, count);
  modport snk(input valid, ctx, top, sum, count);
  modport mon(input valid, ctx, top, sum, count);
endinterface
