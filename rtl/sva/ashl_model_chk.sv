// Assertions for the model store
module ashl_model_chk
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_model_request_if.store model_request,
    ashl_bank_if.store bank,
    ashl_load_if.store load,
    input logic soft_reset_i,
    input logic [XID_W-1:0] arm_xid_i,
    input logic now_taken_i,
    input logic data_write_i
);

  logic model_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) model_open <= 1'b0;
    else if (model_request.req) model_open <= 1'b1;
    else if (model_request.ack) model_open <= 1'b0;
  end

  // Window requests
  a_ack_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.ack |-> model_open);
  a_write_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load.wr_valid |=> !model_request.ack [* LOAD_WR_LAT]);
  a_read_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load.rd_valid |=> !model_request.ack [* LOAD_RD_LAT]);

  // Load bus
  a_one_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load.wr_valid && load.rd_valid));
  a_shadow_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load.wr_valid || load.rd_valid |-> load.bank != bank.active);
  a_no_load_while_swapping :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load.wr_valid |-> !model_request.swap_armed && !model_request.swap_draining);

  // Bank state
  a_armed_or_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(model_request.swap_armed && model_request.swap_draining));
  a_tag_at_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank.tag != bank.active |-> bank.slot_start && model_request.swap_armed);
  a_swap_flips :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank.slot_start && bank.tag != bank.active |=> bank.active == $past(
      bank.tag
  ) && model_request.swap_draining);

  // Swap timing
  logic armed_slot;

  assign armed_slot = model_request.swap_armed && !soft_reset_i && bank.slot_start
      && bank.slot_xid == arm_xid_i;

  a_swap_only_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank.tag != bank.active) == armed_slot);

  a_active_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$stable(
      bank.active
  ) |-> $past(
      armed_slot
  ) || $past(
      now_taken_i
  ));

  // Refused shadow writes
  a_write_refused_disarms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_write_i && (model_request.swap_armed || model_request.swap_draining) |=>
      model_request.ack && model_request.err && !load.wr_valid && !model_request.swap_armed);

  a_done_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.swap_done |-> $past(
      model_request.swap_draining
  ) && !model_request.swap_draining);

endmodule

bind ashl_model ashl_model_chk u_model_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .model_request(model_request),
    .bank(bank),
    .load(load),
    .soft_reset_i(csr.soft_reset),
    .arm_xid_i(arm_xid),
    .now_taken_i(ctrl_write && op_wdata[31] && !ctrl_refused),
    .data_write_i(data_write)
);
