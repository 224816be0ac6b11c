// Saturated class scores and exact sums
interface ashl_score_if;
  import ashl_pkg::*;

  logic                                         valid;
  crossing_ctx_t                                ctx;
  logic          [      GEN_W-1:0]              gen;
  logic          [NUM_CLASSES-1:0][SCORE_W-1:0] score;
  logic          [NUM_CLASSES-1:0][ XSUM_W-1:0] exact_sum;

  modport src(output valid, ctx, gen, score, exact_sum);
  modport snk(input valid, ctx, gen, score, exact_sum);
  modport mon(input valid, ctx, gen, score, exact_sum);
endinterface
