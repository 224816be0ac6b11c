// Flat-port shell around ashl_model for synthesis
module ashl_model_syn
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   soft_reset_i,
    input  logic                   mreq_req_i,
    input  logic                   mreq_we_i,
    input  logic [ AXI_ADDR_W-1:0] mreq_addr_i,
    input  logic [ AXI_DATA_W-1:0] mreq_wdata_i,
    output logic                   mreq_ack_o,
    output logic                   mreq_err_o,
    output logic [ AXI_DATA_W-1:0] mreq_rdata_o,
    output logic                   swap_armed_o,
    output logic                   swap_draining_o,
    output logic                   swap_done_o,
    output logic                   shadow_write_refused_o,
    output logic                   swap_cancelled_o,
    input  logic                   bank_seq_locked_i,
    input  logic                   bank_slot_start_i,
    input  logic [      XID_W-1:0] bank_slot_xid_i,
    output logic                   bank_tag_o,
    output logic                   bank_active_o,
    output logic                   load_wr_valid_o,
    output logic                   load_rd_valid_o,
    output logic                   load_bank_o,
    output logic [ITEM_ADDR_W-1:0] load_addr_o,
    output logic [     PAIR_W-1:0] load_wdata_o,
    output logic [    CHECK_W-1:0] load_wcheck_o,
    input  logic [     PAIR_W-1:0] load_rdata_sort_i,
    input  logic [    CHECK_W-1:0] load_rcheck_sort_i,
    input  logic [     PAIR_W-1:0] load_rdata_feat_i,
    input  logic [    CHECK_W-1:0] load_rcheck_feat_i,
    input  logic [     PAIR_W-1:0] load_rdata_tree_i,
    input  logic [    CHECK_W-1:0] load_rcheck_tree_i,
    input  logic [     PAIR_W-1:0] load_rdata_score_i,
    input  logic [    CHECK_W-1:0] load_rcheck_score_i,
    input  logic [     PAIR_W-1:0] load_rdata_xform_i,
    input  logic [    CHECK_W-1:0] load_rcheck_xform_i,
    input  logic [      GEN_W-1:0] load_gen_active_i
);

  ashl_csr_if csr_bus ();
  ashl_model_request_if mreq_bus ();
  ashl_bank_if bank_bus ();
  ashl_load_if load_bus ();

  assign csr_bus.soft_reset = soft_reset_i;

  assign mreq_bus.req = mreq_req_i;
  assign mreq_bus.we = mreq_we_i;
  assign mreq_bus.addr = mreq_addr_i;
  assign mreq_bus.wdata = mreq_wdata_i;
  assign mreq_ack_o = mreq_bus.ack;
  assign mreq_err_o = mreq_bus.err;
  assign mreq_rdata_o = mreq_bus.rdata;
  assign swap_armed_o = mreq_bus.swap_armed;
  assign swap_draining_o = mreq_bus.swap_draining;
  assign swap_done_o = mreq_bus.swap_done;
  assign shadow_write_refused_o = mreq_bus.shadow_write_refused;
  assign swap_cancelled_o = mreq_bus.swap_cancelled;

  assign bank_bus.seq_locked = bank_seq_locked_i;
  assign bank_bus.slot_start = bank_slot_start_i;
  assign bank_bus.slot_xid = bank_slot_xid_i;
  assign bank_tag_o = bank_bus.tag;
  assign bank_active_o = bank_bus.active;

  assign load_wr_valid_o = load_bus.wr_valid;
  assign load_rd_valid_o = load_bus.rd_valid;
  assign load_bank_o = load_bus.bank;
  assign load_addr_o = load_bus.addr;
  assign load_wdata_o = load_bus.wdata;
  assign load_wcheck_o = load_bus.wcheck;
  assign load_bus.rdata_sort = load_rdata_sort_i;
  assign load_bus.rcheck_sort = load_rcheck_sort_i;
  assign load_bus.rdata_feat = load_rdata_feat_i;
  assign load_bus.rcheck_feat = load_rcheck_feat_i;
  assign load_bus.rdata_tree = load_rdata_tree_i;
  assign load_bus.rcheck_tree = load_rcheck_tree_i;
  assign load_bus.rdata_score = load_rdata_score_i;
  assign load_bus.rcheck_score = load_rcheck_score_i;
  assign load_bus.rdata_xform = load_rdata_xform_i;
  assign load_bus.rcheck_xform = load_rcheck_xform_i;
  assign load_bus.gen_active = load_gen_active_i;

  ashl_model #(
      .CASCADE(CASCADE)
  ) u_model (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .csr   (csr_bus),
      .model_request  (mreq_bus),
      .bank  (bank_bus),
      .load  (load_bus)
  );

endmodule
