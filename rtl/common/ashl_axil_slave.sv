// AXI4-Lite slave front end of a register block. We take one transaction at a
// time, collect the write address and data in either order, and serve a write
// before a read that came with it. The block judges each access in one cycle
// and either answers it at once or forwards it and answers when the target does.
module ashl_axil_slave
  import ashl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
           ashl_axil_if.slave                  axi,
    output logic                               write_o,
    output logic                               write_local_o,
    output logic                               write_forward_o,
    output logic              [AXI_ADDR_W-1:0] write_addr_o,
    output logic              [AXI_DATA_W-1:0] write_data_o,
    input  logic                               write_refuse_i,
    input  logic                               write_forward_i,
    output logic                               read_forward_o,
    output logic              [AXI_ADDR_W-1:0] read_addr_o,
    input  logic                               read_refuse_i,
    input  logic                               read_forward_i,
    input  logic              [AXI_DATA_W-1:0] read_data_i,
    input  logic                               forward_done_i,
    input  logic                               forward_err_i,
    input  logic              [AXI_DATA_W-1:0] forward_data_i,
    output logic                               write_refused_o,
    output logic                               read_refused_o
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef enum logic [2:0] {
    StIdle,
    StCollect,
    StWrite,
    StRead,
    StForward,
    StWriteResp,
    StReadResp
  } state_e;

  state_e state_q;
  state_e state_d;

  logic aw_have_q;
  logic aw_have_d;
  logic w_have_q;
  logic w_have_d;
  logic ar_have_q;
  logic ar_have_d;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [AXI_ADDR_W-1:0] aw_addr_d;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_DATA_W-1:0] w_data_d;
  logic [3:0] w_strb_q;
  logic [3:0] w_strb_d;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [AXI_ADDR_W-1:0] ar_addr_d;
  logic forward_write_q;

  logic awready_q;
  logic wready_q;
  logic arready_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [AXI_DATA_W-1:0] rdata_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic strobe_full;
  logic write_refuse;
  logic read_judged;
  logic read_refuse;
  logic forward_done;

  // AXI ports
  assign axi.awready = awready_q;
  assign axi.wready = wready_q;
  assign axi.arready = arready_q;
  assign axi.bvalid = bvalid_q;
  assign axi.bresp = bresp_q;
  assign axi.rvalid = rvalid_q;
  assign axi.rresp = rresp_q;
  assign axi.rdata = rdata_q;

  assign aw_take = axi.awvalid && awready_q;
  assign w_take = axi.wvalid && wready_q;
  assign ar_take = axi.arvalid && arready_q;

  // Judging cycle
  // A partial strobe refuses a write whatever its address. A forwarded access
  // is judged by its target, so the block's own refusal counts only for the
  // accesses it answers itself.
  assign strobe_full = w_strb_q == 4'hF;
  assign write_refuse = !strobe_full || (write_refuse_i && !write_forward_i);
  assign write_o = state_q == StWrite;
  assign write_local_o = write_o && strobe_full && !write_refuse_i && !write_forward_i;
  assign write_forward_o = write_o && strobe_full && write_forward_i;
  assign write_addr_o = aw_addr_q;
  assign write_data_o = w_data_q;
  assign read_judged = state_q == StRead;
  assign read_refuse = read_refuse_i && !read_forward_i;
  assign read_forward_o = read_judged && read_forward_i;
  assign read_addr_o = ar_addr_q;
  assign forward_done = state_q == StForward && forward_done_i;

  // Transaction sequencing
  always_comb begin
    state_d   = state_q;
    aw_have_d = aw_have_q;
    w_have_d  = w_have_q;
    ar_have_d = ar_have_q;
    aw_addr_d = aw_addr_q;
    w_data_d  = w_data_q;
    w_strb_d  = w_strb_q;
    ar_addr_d = ar_addr_q;

    unique case (state_q)
      StIdle, StCollect: begin
        if (aw_take) begin
          aw_have_d = 1'b1;
          aw_addr_d = axi.awaddr;
        end
        if (w_take) begin
          w_have_d = 1'b1;
          w_data_d = axi.wdata;
          w_strb_d = axi.wstrb;
        end
        if (ar_take) begin
          ar_have_d = 1'b1;
          ar_addr_d = axi.araddr;
        end

        if (aw_have_d && w_have_d) state_d = StWrite;
        else if (aw_have_d || w_have_d) state_d = StCollect;
        else if (ar_have_d) state_d = StRead;
      end
      StWrite: begin
        aw_have_d = 1'b0;
        w_have_d  = 1'b0;
        state_d   = write_forward_o ? StForward : StWriteResp;
      end
      StRead: begin
        ar_have_d = 1'b0;
        state_d   = read_forward_o ? StForward : StReadResp;
      end
      StForward: begin
        if (forward_done_i) state_d = forward_write_q ? StWriteResp : StReadResp;
      end
      StWriteResp: begin
        // A read accepted together with the write waits here until B is taken.
        if (axi.bready) state_d = ar_have_q ? StRead : StIdle;
      end
      StReadResp: begin
        if (axi.rready) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      aw_have_q <= 1'b0;
      w_have_q  <= 1'b0;
      ar_have_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      aw_have_q <= aw_have_d;
      w_have_q  <= w_have_d;
      ar_have_q <= ar_have_d;
      awready_q <= state_d == StIdle || (state_d == StCollect && !aw_have_d);
      wready_q  <= state_d == StIdle || (state_d == StCollect && !w_have_d);
      arready_q <= state_d == StIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_addr_q <= aw_addr_d;
    w_data_q  <= w_data_d;
    w_strb_q  <= w_strb_d;
    ar_addr_q <= ar_addr_d;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forward_write_q <= 1'b0;
    end else if (write_forward_o || read_forward_o) begin
      forward_write_q <= write_forward_o;
    end
  end

  // AXI responses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
      rvalid_q <= 1'b0;
      rresp_q  <= RespOkay;
      rdata_q  <= '0;
    end else begin
      if (write_o && !write_forward_o) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_refuse ? RespSlvErr : RespOkay;
      end else if (forward_done && forward_write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= forward_err_i ? RespSlvErr : RespOkay;
      end else if (axi.bready) begin
        bvalid_q <= 1'b0;
      end

      if (read_judged && !read_forward_o) begin
        rvalid_q <= 1'b1;
        rresp_q  <= read_refuse ? RespSlvErr : RespOkay;
        rdata_q  <= read_refuse ? '0 : read_data_i;
      end else if (forward_done && !forward_write_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= forward_err_i ? RespSlvErr : RespOkay;
        rdata_q  <= forward_err_i ? '0 : forward_data_i;
      end else if (axi.rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Refusals, in the cycle before the response rises
  assign write_refused_o = (write_o && write_refuse)
      || (forward_done && forward_err_i && forward_write_q);
  assign read_refused_o = (read_judged && read_refuse)
      || (forward_done && forward_err_i && !forward_write_q);

endmodule
