// Decisions ahead of the release point
interface ashl_dec_if;
  import ashl_pkg::*;

  logic                                         valid;
  crossing_ctx_t                                ctx;
  logic          [      GEN_W-1:0]              gen;
  logic          [   NUM_TRIG-1:0]              trig;
  logic                                         accept;
  logic          [   NUM_TRIG-1:0]              candidate;
  logic          [NUM_CLASSES-1:0][SCORE_W-1:0] score;
  logic          [NUM_CLASSES-1:0][  OUT_W-1:0] out;

  modport src(output valid, ctx, gen, trig, accept, candidate, score, out);
  modport snk(input valid, ctx, gen, trig, accept, candidate, score, out);
  modport mon(input valid, ctx, gen, trig, accept, candidate, score, out);
endinterface
