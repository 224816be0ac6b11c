// One released frame per crossing at T0 + L, from the output controller to the register block
interface ashl_trk_release_if;
  import ashl_trk_pkg::*;

  logic                          valid;
  trk_ctx_t                      ctx;
  logic     [TRACK_COUNT_W-1:0]  tracks;

  modport src(output valid, ctx, tracks);
  modport snk(input valid, ctx, tracks);
  modport mon(input valid, ctx, tracks);
endinterface
