// Fit results, two per cycle over 11 beats, the last at T0 + 50
// Result r of beat b belongs to slot 2b + r. The context is final on the last beat.
interface ashl_trk_fit_if;
  import ashl_trk_pkg::*;

  logic                                 valid;
  logic                                 sof;
  logic                                 eof;
  logic     [ashl_pkg::WORD_IDX_W-1:0]  beat;
  trk_ctx_t                             ctx;
  fit_t     [        NUM_FITTERS-1:0]   result;

  modport src(output valid, sof, eof, beat, ctx, result);
  modport snk(input valid, sof, eof, beat, ctx, result);
  modport mon(input valid, sof, eof, beat, ctx, result);
endinterface
