// Per-engine class sums
interface ashl_esum_if;
  import ashl_pkg::*;

  logic                                                         valid;
  crossing_ctx_t                                                ctx;
  logic          [NUM_ENGINES-1:0][NUM_CLASSES-1:0][ESUM_W-1:0] esum;

  modport src(output valid, ctx, esum);
  modport snk(input valid, ctx, esum);
  modport mon(input valid, ctx, esum);
endinterface
