// Register block under an AXI4-Lite master that follows the channel rules
module ashl_regs_formal
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  awvalid_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic                  wvalid_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [           3:0] wstrb_i,
    input logic                  bready_i,
    input logic                  arvalid_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic                  rready_i,
    input logic                  model_ack_i,
    input logic                  model_err_i,
    input logic [AXI_DATA_W-1:0] model_rdata_i,
    input logic                  page_ack_i,
    input logic                  page_err_i,
    input logic [AXI_DATA_W-1:0] page_rdata_i
);

  localparam logic [1:0] RespSlvErr = 2'b10;

  ashl_axil_if axi ();
  ashl_csr_if csr ();
  ashl_model_request_if model_request ();
  ashl_reg_request_if reg_request ();

  logic dp_rst_n;
  logic irq;

  assign axi.awvalid = awvalid_i;
  assign axi.awaddr  = awaddr_i;
  assign axi.wvalid  = wvalid_i;
  assign axi.wdata   = wdata_i;
  assign axi.wstrb   = wstrb_i;
  assign axi.bready  = bready_i;
  assign axi.arvalid = arvalid_i;
  assign axi.araddr  = araddr_i;
  assign axi.rready  = rready_i;
  assign model_request.ack    = model_ack_i;
  assign model_request.err    = model_err_i;
  assign model_request.rdata  = model_rdata_i;
  assign reg_request.ack    = page_ack_i;
  assign reg_request.err    = page_err_i;
  assign reg_request.rdata  = page_rdata_i;

  ashl_regs #(
      .CASCADE(CASCADE)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi          (axi),
      .csr          (csr),
      .model_request(model_request),
      .reg_request  (reg_request),
      .dp_rst_no    (dp_rst_n),
      .irq_o        (irq)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The master holds a valid with its payload until it is taken
  logic                  aw_wait_q;
  logic                  w_wait_q;
  logic                  ar_wait_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [           3:0] wstrb_q;
  logic [AXI_ADDR_W-1:0] araddr_q;

  always_ff @(posedge clk_i) begin
    aw_wait_q <= rst_ni && awvalid_i && !axi.awready;
    w_wait_q  <= rst_ni && wvalid_i && !axi.wready;
    ar_wait_q <= rst_ni && arvalid_i && !axi.arready;
    awaddr_q  <= awaddr_i;
    wdata_q   <= wdata_i;
    wstrb_q   <= wstrb_i;
    araddr_q  <= araddr_i;
  end

  // Model store and monitor pages answer once per request
  logic model_open_q;
  logic page_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_open_q <= 1'b0;
      page_open_q  <= 1'b0;
    end else begin
      if (model_request.req) model_open_q <= 1'b1;
      else if (model_ack_i) model_open_q <= 1'b0;
      if (reg_request.req) page_open_q <= 1'b1;
      else if (page_ack_i || page_err_i) page_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (aw_wait_q) assume (awvalid_i && awaddr_i == awaddr_q);
    if (w_wait_q) assume (wvalid_i && wdata_i == wdata_q && wstrb_i == wstrb_q);
    if (ar_wait_q) assume (arvalid_i && araddr_i == araddr_q);
    if (model_ack_i) assume (model_open_q && !model_request.req);
    if (model_err_i) assume (model_ack_i);
    if (page_ack_i || page_err_i) assume (page_open_q && !reg_request.req);
  end

  // Accepted and not yet answered
  logic       aw_open_q;
  logic       w_open_q;
  logic       ar_open_q;
  logic [3:0] strb_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      if (awvalid_i && axi.awready) aw_open_q <= 1'b1;
      else if (axi.bvalid && bready_i) aw_open_q <= 1'b0;
      if (wvalid_i && axi.wready) w_open_q <= 1'b1;
      else if (axi.bvalid && bready_i) w_open_q <= 1'b0;
      if (arvalid_i && axi.arready) ar_open_q <= 1'b1;
      else if (axi.rvalid && rready_i) ar_open_q <= 1'b0;
    end
    if (wvalid_i && axi.wready) strb_open_q <= wstrb_i;
  end

  // Previous cycle
  logic                  rst_q;
  logic                  b_wait_q;
  logic [           1:0] bresp_q;
  logic                  r_wait_q;
  logic [           1:0] rresp_q;
  logic [AXI_DATA_W-1:0] rdata_q;
  logic                  write_refused_q;
  logic                  read_refused_q;

  always_ff @(posedge clk_i) begin
    rst_q           <= rst_ni;
    b_wait_q        <= rst_ni && axi.bvalid && !bready_i;
    bresp_q         <= axi.bresp;
    r_wait_q        <= rst_ni && axi.rvalid && !rready_i;
    rresp_q         <= axi.rresp;
    rdata_q         <= axi.rdata;
    write_refused_q <= rst_ni && u_regs.write_refused;
    read_refused_q  <= rst_ni && u_regs.read_refused;
  end

  always_comb begin
    if (started_q && !rst_q) begin
      assert (!axi.awready && !axi.wready && !axi.arready && !axi.bvalid && !axi.rvalid);
    end
    if (started_q && rst_ni && rst_q) begin
      // Held until taken
      if (b_wait_q) assert (axi.bvalid && axi.bresp == bresp_q);
      if (r_wait_q) assert (axi.rvalid && axi.rresp == rresp_q && axi.rdata == rdata_q);

      // Only for an accepted request, and one at a time
      if (axi.bvalid) assert (aw_open_q && w_open_q);
      if (axi.rvalid) assert (ar_open_q);
      assert (!(axi.bvalid && axi.rvalid));
      if (aw_open_q) assert (!axi.awready);
      if (w_open_q) assert (!axi.wready);
      if (ar_open_q || aw_open_q || w_open_q) assert (!axi.arready);
      if (ar_open_q && !aw_open_q && !w_open_q) assert (!axi.awready && !axi.wready);

      // The other half of a write is always taken next, in either order
      if (aw_open_q && !w_open_q) assert (axi.wready);
      if (w_open_q && !aw_open_q) assert (axi.awready);

      // Refusals
      if (axi.bvalid && strb_open_q != 4'hF) assert (axi.bresp == RespSlvErr);
      if (write_refused_q) assert (axi.bvalid && axi.bresp == RespSlvErr);
      if (read_refused_q) assert (axi.rvalid && axi.rresp == RespSlvErr);
      if (axi.bvalid) assert (axi.bresp inside {2'b00, RespSlvErr});
      if (axi.rvalid) assert (axi.rresp inside {2'b00, RespSlvErr});
    end
  end

endmodule
