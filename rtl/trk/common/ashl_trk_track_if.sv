// Selected tracks in pT order, a one-cycle strobe at T0 + 56
interface ashl_trk_track_if;
  import ashl_trk_pkg::*;

  logic                                 valid;
  trk_ctx_t                             ctx;
  logic     [     TRACK_COUNT_W-1:0]    count;
  track_t   [        NUM_TRACKS-1:0]    track;

  modport src(output valid, ctx, count, track);
  modport snk(input valid, ctx, count, track);
  modport mon(input valid, ctx, count, track);
endinterface
