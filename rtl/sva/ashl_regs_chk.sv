// Assertions for the register block
module ashl_regs_chk
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_axil_if.slave axi,
    ashl_model_request_if.regs model_request,
    input logic write_refused_i,
    input logic read_refused_i
);

  logic aw_open;
  logic w_open;
  logic ar_open;
  logic model_open;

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

  // Ports quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=>
      !axi.awready && !axi.wready && !axi.arready && !axi.bvalid && !axi.rvalid);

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

  // Responses only for accepted requests
  a_b_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi.bvalid |-> aw_open && w_open);
  a_r_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi.rvalid |-> ar_open);
  a_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.bvalid |-> axi.bresp inside {2'b00, 2'b10});
  a_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.rvalid |-> axi.rresp inside {2'b00, 2'b10});

  // One transaction at a time
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aw_open |-> !axi.awready) and (w_open |-> !axi.wready));
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_open |-> !axi.arready);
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
  logic [3:0] strb_open;

  always_ff @(posedge clk_i) begin
    if (axi.wvalid && axi.wready) strb_open <= axi.wstrb;
  end

  a_partial_strobe_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi.bvalid && strb_open != 4'hF |-> axi.bresp == 2'b10);
  a_write_refused_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_refused_i |=> axi.bvalid && axi.bresp == 2'b10);
  a_read_refused_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_refused_i |=> axi.rvalid && axi.rresp == 2'b10);

  // Model requests
  a_model_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.req |-> !model_open);
  a_model_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_request.ack |-> model_open);

endmodule

bind ashl_regs ashl_regs_chk u_regs_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi(axi),
    .model_request(model_request),
    .write_refused_i(write_refused),
    .read_refused_i(read_refused)
);
