// Assertions for the track model store
module ashl_trk_model_chk
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_model_request_if.store model_request,
    ashl_bank_if.store bank,
    ashl_trk_load_if.store load,
    input logic soft_reset_i,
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
      load.request.wr_valid |=> !model_request.ack [* LOAD_WR_LAT]);
  a_read_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load.request.rd_valid |=> !model_request.ack [* LOAD_RD_LAT]);

  // Load bus
  a_one_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(load.request.wr_valid && load.request.rd_valid));
  a_shadow_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load.request.wr_valid || load.request.rd_valid |-> load.request.bank != bank.active);
  a_no_load_while_swapping :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load.request.wr_valid |-> !model_request.swap_armed && !model_request.swap_draining);

  // Bank state
  a_armed_or_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(model_request.swap_armed && model_request.swap_draining));
  a_tag_at_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank.tag != bank.active |-> bank.slot_start && model_request.swap_armed && !soft_reset_i);
  a_swap_flips :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank.tag != bank.active |=> bank.active == $past(
      bank.tag
  ) && model_request.swap_draining);
  a_no_swap_while_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.swap_draining |=> $stable(
      bank.active
  ));

  // Drain length
  a_drain_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || soft_reset_i) $rose(
      model_request.swap_draining
  ) |-> model_request.swap_draining [* DRAIN_CYCLES - 1] ##1
      (!model_request.swap_draining && model_request.swap_done));

  a_done_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.swap_done |-> $past(
      model_request.swap_draining
  ) && !model_request.swap_draining);

  // Refused shadow writes
  a_write_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_write_i && (model_request.swap_armed || model_request.swap_draining) |=>
      model_request.ack && model_request.err && model_request.shadow_write_refused
      && !load.request.wr_valid && !model_request.swap_armed);

endmodule

bind ashl_trk_model ashl_trk_model_chk u_model_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .model_request(model_request),
    .bank(bank),
    .load(load),
    .soft_reset_i(csr.soft_reset),
    .data_write_i(data_write)
);
