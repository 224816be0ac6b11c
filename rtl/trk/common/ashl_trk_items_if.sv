// Scalar model items of both banks, decoded, from the model store to the units
// Each unit takes the bank named by the tag of the crossing it holds.
interface ashl_trk_items_if;
  import ashl_trk_pkg::*;

  trk_scalars_t    [1:0] scalars;
  trk_scalar_err_t [1:0] err;

  modport store(output scalars, err);
  modport unit(input scalars, err);
endinterface
