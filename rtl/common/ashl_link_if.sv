// Link word beats of a receiver, one payload per lane
interface ashl_link_if;
  import ashl_pkg::*;

  logic                                          valid;
  logic                                          sof;
  logic                                          eof;
  logic          [WORD_IDX_W-1:0]                word;
  crossing_ctx_t                                 ctx;
  logic          [ NUM_LANES-1:0][PAYLOAD_W-1:0] payload;

  modport src(output valid, sof, eof, word, ctx, payload);
  modport snk(input valid, sof, eof, word, ctx, payload);
  modport mon(input valid, sof, eof, word, ctx, payload);
endinterface
