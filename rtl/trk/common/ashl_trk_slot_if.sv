// Fit slots from the combination builder to the fitters, a one-cycle strobe at T0 + 29
interface ashl_trk_slot_if;
  import ashl_trk_pkg::*;

  logic                      valid;
  trk_ctx_t                  ctx;
  slot_t    [NUM_SLOTS-1:0]  slot;

  modport src(output valid, ctx, slot);
  modport snk(input valid, ctx, slot);
  modport mon(input valid, ctx, slot);
endinterface
