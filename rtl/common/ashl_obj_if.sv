// Unpacked link words, receiver to sorter
interface ashl_obj_if;
  import ashl_pkg::*;

  logic                           valid;
  logic                           sof;
  logic                           eof;
  logic          [WORD_IDX_W-1:0] word;
  crossing_ctx_t                  ctx;
  obj_t          [ NUM_LANES-1:0] obj;

  modport src(output valid, sof, eof, word, ctx, obj);
  modport snk(input valid, sof, eof, word, ctx, obj);
  modport mon(input valid, sof, eof, word, ctx, obj);
endinterface
