// Road list from the matcher to the combination builder, a one-cycle strobe at T0 + 24
interface ashl_trk_road_if;
  import ashl_trk_pkg::*;

  logic                      valid;
  trk_ctx_t                  ctx;
  road_t    [NUM_ROADS-1:0]  road;

  modport src(output valid, ctx, road);
  modport snk(input valid, ctx, road);
  modport mon(input valid, ctx, road);
endinterface
