// Released crossings from the latency controller
interface ashl_release_if;
  import ashl_pkg::*;

  logic                                valid;
  logic [ DEC_WORD_W-1:0]              word;
  logic [      GEN_W-1:0]              gen;
  logic [   NUM_TRIG-1:0]              candidate;
  logic [NUM_CLASSES-1:0][SCORE_W-1:0] score;
  logic [NUM_CLASSES-1:0][  OUT_W-1:0] out;

  modport src(output valid, word, gen, candidate, score, out);
  modport snk(input valid, word, gen, candidate, score, out);
  modport mon(input valid, word, gen, candidate, score, out);
endinterface
