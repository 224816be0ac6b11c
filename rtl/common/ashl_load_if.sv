// Model load bus with read-back
interface ashl_load_if;
  import ashl_pkg::*;

  // Request to the shadow bank
  logic                        wr_valid;
  logic                        rd_valid;
  logic                        bank;
  logic      [ITEM_ADDR_W-1:0] addr;
  logic      [     PAIR_W-1:0] wdata;
  logic      [    CHECK_W-1:0] wcheck;

  // Request word
  load_req_t                   request;

  assign request = '{wr_valid, rd_valid, bank, addr, wdata, wcheck};

  // Read-back per unit
  // Every unit drives zero when it is not addressed, because the model store
  // ORs the answers. An addressed unit answers LOAD_RD_LAT cycles after rd_valid.
  logic [ PAIR_W-1:0] rdata_sort;
  logic [CHECK_W-1:0] rcheck_sort;
  logic [ PAIR_W-1:0] rdata_feat;
  logic [CHECK_W-1:0] rcheck_feat;
  logic [ PAIR_W-1:0] rdata_tree;
  logic [CHECK_W-1:0] rcheck_tree;
  logic [ PAIR_W-1:0] rdata_score;
  logic [CHECK_W-1:0] rcheck_score;
  logic [ PAIR_W-1:0] rdata_xform;
  logic [CHECK_W-1:0] rcheck_xform;

  // Active bank generation
  logic [  GEN_W-1:0] gen_active;

  modport store(
      output wr_valid, rd_valid, bank, addr, wdata, wcheck,
      input rdata_sort, rcheck_sort, rdata_feat, rcheck_feat, rdata_tree, rcheck_tree,
      input rdata_score, rcheck_score, rdata_xform, rcheck_xform, gen_active
  );
  modport sort(input request, output rdata_sort, rcheck_sort);
  modport feat(input request, output rdata_feat, rcheck_feat);
  modport tree(input wr_valid, rd_valid, bank, addr, wdata, wcheck, output rdata_tree, rcheck_tree);
  modport score(input request, output rdata_score, rcheck_score, gen_active);
  modport xform(input request, output rdata_xform, rcheck_xform);
  modport mon(
      input wr_valid, rd_valid, bank, addr, wdata, wcheck,
      input rdata_sort, rcheck_sort, rdata_feat, rcheck_feat, rdata_tree, rcheck_tree,
      input rdata_score, rcheck_score, rdata_xform, rcheck_xform, gen_active
  );
endinterface
