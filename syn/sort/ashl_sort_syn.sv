// Flat-port shell around ashl_sort for synthesis and lint
module ashl_sort_syn
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic obj_valid_i,
    input logic obj_sof_i,
    input logic obj_eof_i,
    input logic [WORD_IDX_W-1:0] obj_word_i,
    input crossing_ctx_t obj_ctx_i,
    input obj_t [NUM_LANES-1:0] obj_obj_i,
    input logic load_wr_valid_i,
    input logic load_rd_valid_i,
    input logic load_bank_i,
    input logic [ITEM_ADDR_W-1:0] load_addr_i,
    input logic [PAIR_W-1:0] load_wdata_i,
    input logic [CHECK_W-1:0] load_wcheck_i,
    output logic [PAIR_W-1:0] load_rdata_o,
    output logic [CHECK_W-1:0] load_rcheck_o,
    output logic sorted_valid_o,
    output crossing_ctx_t sorted_ctx_o,
    output obj_t [NUM_TYPES-1:0][TOP_N-1:0] sorted_top_o,
    output logic [NUM_TYPES-1:0][SUM_W-1:0] sorted_sum_o,
    output logic [NUM_TYPES-1:0][COUNT_W-1:0] sorted_count_o
);

  ashl_obj_if obj_bus ();
  ashl_load_if load_bus ();
  ashl_sorted_if sorted_bus ();

  assign obj_bus.valid = obj_valid_i;
  assign obj_bus.sof = obj_sof_i;
  assign obj_bus.eof = obj_eof_i;
  assign obj_bus.word = obj_word_i;
  assign obj_bus.ctx = obj_ctx_i;
  assign obj_bus.obj = obj_obj_i;

  assign load_bus.wr_valid = load_wr_valid_i;
  assign load_bus.rd_valid = load_rd_valid_i;
  assign load_bus.bank = load_bank_i;
  assign load_bus.addr = load_addr_i;
  assign load_bus.wdata = load_wdata_i;
  assign load_bus.wcheck = load_wcheck_i;
  assign load_rdata_o = load_bus.rdata_sort;
  assign load_rcheck_o = load_bus.rcheck_sort;

  // Read-back of the other units
  assign load_bus.rdata_feat = '0;
  assign load_bus.rcheck_feat = '0;
  assign load_bus.rdata_tree = '0;
  assign load_bus.rcheck_tree = '0;
  assign load_bus.rdata_score = '0;
  assign load_bus.rcheck_score = '0;
  assign load_bus.rdata_xform = '0;
  assign load_bus.rcheck_xform = '0;
  assign load_bus.gen_active = '0;

  logic unused_load;
  assign unused_load = ^{load_bus.rdata_feat, load_bus.rcheck_feat, load_bus.rdata_tree,
                         load_bus.rcheck_tree, load_bus.rdata_score, load_bus.rcheck_score,
                         load_bus.rdata_xform, load_bus.rcheck_xform, load_bus.gen_active};

  assign sorted_valid_o = sorted_bus.valid;
  assign sorted_ctx_o = sorted_bus.ctx;
  assign sorted_top_o = sorted_bus.top;
  assign sorted_sum_o = sorted_bus.sum;
  assign sorted_count_o = sorted_bus.count;

  ashl_sort u_sort (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .obj      (obj_bus),
      .load     (load_bus),
      .sorted   (sorted_bus)
  );

endmodule
