// Flat-port shell around ashl_trk_model for synthesis
module ashl_trk_model_syn
  import ashl_pkg::AXI_ADDR_W;
  import ashl_pkg::AXI_DATA_W;
  import ashl_pkg::XID_W;
  import ashl_trk_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               soft_reset_i,
    input  logic                               mreq_req_i,
    input  logic                               mreq_we_i,
    input  logic            [  AXI_ADDR_W-1:0] mreq_addr_i,
    input  logic            [  AXI_DATA_W-1:0] mreq_wdata_i,
    output logic                               mreq_ack_o,
    output logic                               mreq_err_o,
    output logic            [  AXI_DATA_W-1:0] mreq_rdata_o,
    output logic                               swap_armed_o,
    output logic                               swap_draining_o,
    output logic                               swap_done_o,
    output logic                               shadow_write_refused_o,
    output logic                               swap_cancelled_o,
    input  logic                               bank_seq_locked_i,
    input  logic                               bank_slot_start_i,
    input  logic            [       XID_W-1:0] bank_slot_xid_i,
    output logic                               bank_tag_o,
    output logic                               bank_active_o,
    output trk_load_req_t                      load_request_o,
    input  logic            [ LOAD_DATA_W-1:0] load_rdata_match_i,
    input  logic            [LOAD_CHECK_W-1:0] load_rcheck_match_i,
    input  logic            [ LOAD_DATA_W-1:0] load_rdata_fit_i,
    input  logic            [LOAD_CHECK_W-1:0] load_rcheck_fit_i,
    output trk_scalars_t    [             1:0] items_scalars_o,
    output trk_scalar_err_t [             1:0] items_err_o
);

  ashl_trk_csr_if csr_bus ();
  ashl_model_request_if mreq_bus ();
  ashl_bank_if bank_bus ();
  ashl_trk_load_if load_bus ();
  ashl_trk_items_if items_bus ();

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

  assign load_request_o = load_bus.request;
  assign load_bus.rdata_match = load_rdata_match_i;
  assign load_bus.rcheck_match = load_rcheck_match_i;
  assign load_bus.rdata_fit = load_rdata_fit_i;
  assign load_bus.rcheck_fit = load_rcheck_fit_i;

  assign items_scalars_o = items_bus.scalars;
  assign items_err_o = items_bus.err;

  ashl_trk_model u_model (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr          (csr_bus),
      .model_request(mreq_bus),
      .bank         (bank_bus),
      .load         (load_bus),
      .items        (items_bus)
  );

endmodule
