// Transformed outputs with the raw scores
interface ashl_xform_out_if;
  import ashl_pkg::*;

  logic                                         valid;
  crossing_ctx_t                                ctx;
  logic          [      GEN_W-1:0]              gen;
  logic          [NUM_CLASSES-1:0][SCORE_W-1:0] score;
  logic          [NUM_CLASSES-1:0][  OUT_W-1:0] out;

  modport src(output valid, ctx, gen, score, out);
  modport snk(input valid, ctx, gen, score, out);
  modport mon(input valid, ctx, gen, score, out);
endinterface
