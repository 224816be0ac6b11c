// Feature beats
interface ashl_feat_if;
  import ashl_pkg::*;

  logic                                       valid;
  logic                                       beat;
  crossing_ctx_t                              ctx;
  logic          [FEAT_UNITS-1:0][FEAT_W-1:0] feature;

  modport src(output valid, beat, ctx, feature);
  modport snk(input valid, beat, ctx, feature);
  modport mon(input valid, beat, ctx, feature);
endinterface
