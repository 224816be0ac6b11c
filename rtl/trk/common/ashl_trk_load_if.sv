// Track model load bus with read-back
// A unit that is not addressed drives zero, because the model store ORs the answers.
// An addressed unit answers LOAD_RD_LAT cycles after rd_valid.
interface ashl_trk_load_if;
  import ashl_trk_pkg::*;

  trk_load_req_t                    request;
  logic          [ LOAD_DATA_W-1:0] rdata_match;
  logic          [LOAD_CHECK_W-1:0] rcheck_match;
  logic          [ LOAD_DATA_W-1:0] rdata_fit;
  logic          [LOAD_CHECK_W-1:0] rcheck_fit;

  modport store(output request, input rdata_match, rcheck_match, rdata_fit, rcheck_fit);
  modport match(input request, output rdata_match, rcheck_match);
  modport fit(input request, output rdata_fit, rcheck_fit);
  modport mon(input request, rdata_match, rcheck_match, rdata_fit, rcheck_fit);
endinterface
