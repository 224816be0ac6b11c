// Assertions for the track register block
module ashl_trk_regs_chk
  import ashl_trk_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
          ashl_axil_if.slave                       axi,
          ashl_model_request_if.regs               model_request,
          ashl_trk_release_if.snk                  frames,
    input logic                                    write_refused_i,
    input logic                                    read_refused_i,
    input logic                                    soft_reset_i,
    input logic                      [  LAT_W-1:0] latency_i,
    input logic                      [NUM_IRQ-1:0] irq_status_i,
    input logic                      [NUM_IRQ-1:0] irq_enable_i,
    input logic                                    irq_i,
    input logic                                    stat_done_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned UnusedIrq = 9;

  logic aw_open;
  logic w_open;
  logic ar_open;
  logic model_open;
  logic [3:0] strb_open;

  // Accepted but not yet answered
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_open    <= 1'b0;
      w_open     <= 1'b0;
      ar_open    <= 1'b0;
      model_open <= 1'b0;
    end else begin
      if (axi.awvalid && axi.awready) aw_open <= 1'b1;
      else if (axi.bvalid && axi.bready) aw_open <= 1'b0;
      if (axi.wvalid && axi.wready) w_open <= 1'b1;
      else if (axi.bvalid && axi.bready) w_open <= 1'b0;
      if (axi.arvalid && axi.arready) ar_open <= 1'b1;
      else if (axi.rvalid && axi.rready) ar_open <= 1'b0;
      if (model_request.req) model_open <= 1'b1;
      else if (model_request.ack) model_open <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi.wvalid && axi.wready) strb_open <= axi.wstrb;
  end

  // Ports quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=>
      !axi.awready && !axi.wready && !axi.arready && !axi.bvalid && !axi.rvalid && !irq_i);

  // Responses held until taken
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.bvalid && !axi.bready |=> axi.bvalid && $stable(
      axi.bresp
  ));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.rvalid && !axi.rready |=> axi.rvalid && $stable(
      axi.rresp
  ) && $stable(
      axi.rdata
  ));

  // Responses only for accepted requests, OKAY or SLVERR
  a_b_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi.bvalid |-> aw_open && w_open);
  a_r_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi.rvalid |-> ar_open);
  a_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.bvalid |-> axi.bresp == RespOkay || axi.bresp == RespSlvErr);
  a_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.rvalid |-> axi.rresp == RespOkay || axi.rresp == RespSlvErr);

  // One transaction at a time
  a_one_write_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_open |-> !axi.awready);
  a_one_write_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_open |-> !axi.wready);
  a_read_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_open || aw_open || w_open |-> !axi.arready);
  a_no_new_while_answering :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.bvalid || axi.rvalid |-> !axi.awready && !axi.wready && !axi.arready);
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(axi.bvalid && axi.rvalid));

  // Write halves in either order
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_open && !w_open |-> axi.wready);
  a_aw_after_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_open && !aw_open |-> axi.awready);

  // SLVERR cases
  a_partial_strobe_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.bvalid && strb_open != 4'hF |-> axi.bresp == RespSlvErr);
  a_write_refused_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_refused_i |=> axi.bvalid && axi.bresp == RespSlvErr);
  a_read_refused_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_refused_i |=> axi.rvalid && axi.rresp == RespSlvErr && axi.rdata == '0);

  // Model requests, one at a time
  a_model_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.req |-> !model_open);
  a_model_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.ack |-> model_open);

  // Interrupt line
  a_irq_is_status_and_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_i == |(irq_status_i & irq_enable_i));
  a_unused_source_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !irq_status_i[UnusedIrq] && !irq_enable_i[UnusedIrq]);

  // LATENCY moves only in soft reset and stays in range
  a_latency_in_soft_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $changed(
      latency_i
  ) |-> $past(
      soft_reset_i
  ));
  a_latency_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latency_i >= LAT_W'(L_MIN) && latency_i <= LAT_W'(L_MAX));

  // Statistics intervals end on a released frame
  a_stat_done_with_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_done_i |-> frames.valid);

endmodule

bind ashl_trk_regs ashl_trk_regs_chk u_regs_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi(axi),
    .model_request(model_request),
    .frames(frames),
    .write_refused_i(write_refused),
    .read_refused_i(read_refused),
    .soft_reset_i(soft_reset),
    .latency_i(latency_q),
    .irq_status_i(irq_status),
    .irq_enable_i(irq_enable),
    .irq_i(irq_o),
    .stat_done_i(stat_done)
);
