// Banked transform items: two banks of SECDED codewords in flops, written and
// read back over the load bus. Every cycle both banks are decoded into
// registers, already gated by their own order and mode, so the datapath only
// picks a bank per stage. The sbe and dbe bits cover the items a crossing of
// that bank uses: XF_CTRL, the shape of its mode and the coefficients up to
// its order.
module ashl_xform_items
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
           ashl_load_if.xform       load,
    output xf_model_t         [1:0] model_o
);

  localparam int unsigned RD_PIPE = LOAD_RD_LAT - 2;

  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [ITEM_IDX_W-1:0] index;
  } read_req_t;

  logic                        wr_q;
  logic                        rd_q;
  logic                        bank_q;
  logic      [ITEM_ADDR_W-1:0] addr_q;
  logic      [     ITEM_W-1:0] wdata_q;
  logic      [    CHECK_W-1:0] wcheck_q;

  logic                        hit;
  logic      [ ITEM_IDX_W-1:0] index;

  logic      [  WORD_CW_W-1:0] cw_q     [      2] [ITEM_COUNT];
  read_req_t                   req_q    [RD_PIPE];
  logic      [     PAIR_W-1:0] rdata_q;
  logic      [    CHECK_W-1:0] rcheck_q;

  // Coefficients use bits 19:0 and the control item a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     ITEM_W-1:0] item_data[      2] [ITEM_COUNT];
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ ITEM_COUNT-1:0] item_sbe [      2];
  logic      [ ITEM_COUNT-1:0] item_dbe [      2];
  xf_model_t [            1:0] model_d;
  xf_model_t [            1:0] model_q;

  // Load bus entry
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_q <= 1'b0;
      rd_q <= 1'b0;
    end else begin
      wr_q <= load.wr_valid;
      rd_q <= load.rd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q   <= load.bank;
    addr_q   <= load.addr;
    wdata_q  <= load.wdata[ITEM_W-1:0];
    wcheck_q <= load.wcheck;
  end

  // Address decode
  always_comb begin
    hit   = 1'b0;
    index = '0;
    if (addr_q >= ITEM_XF_CTRL && addr_q <= ITEM_EXP_SHAPE) begin
      hit   = 1'b1;
      index = ITEM_IDX_W'(addr_q - ITEM_XF_CTRL);
    end
    for (int set = 0; set < COEF_SETS; set++) begin
      if (addr_q >= COEF_BASE[set] && addr_q < COEF_BASE[set] + ITEM_ADDR_W'(PADE_TERMS)) begin
        hit   = 1'b1;
        index = ITEM_IDX_W'(IDX_COEF + set * PADE_TERMS) + ITEM_IDX_W'(addr_q - COEF_BASE[set]);
      end
    end
  end

  // Codeword storage
  always_ff @(posedge clk_i) begin
    if (wr_q && hit) begin
      cw_q[bank_q][index] <= {wcheck_q, wdata_q};
    end
  end

  // Read-back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < RD_PIPE; i++) begin
        req_q[i].valid <= 1'b0;
      end
    end else begin
      req_q[0].valid <= rd_q && hit;
      for (int i = 1; i < RD_PIPE; i++) begin
        req_q[i].valid <= req_q[i-1].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    req_q[0].bank  <= bank_q;
    req_q[0].index <= index;
    for (int i = 1; i < RD_PIPE; i++) begin
      req_q[i].bank  <= req_q[i-1].bank;
      req_q[i].index <= req_q[i-1].index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      rcheck_q <= '0;
    end else if (req_q[RD_PIPE-1].valid) begin
      rdata_q  <= PAIR_W'(cw_q[req_q[RD_PIPE-1].bank][req_q[RD_PIPE-1].index][ITEM_W-1:0]);
      rcheck_q <= cw_q[req_q[RD_PIPE-1].bank][req_q[RD_PIPE-1].index][WORD_CW_W-1:ITEM_W];
    end else begin
      rdata_q  <= '0;
      rcheck_q <= '0;
    end
  end

  assign load.rdata_xform  = rdata_q;
  assign load.rcheck_xform = rcheck_q;

  // SECDED decode of both banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar i = 0; i < ITEM_COUNT; i++) begin : g_item
      ashl_secded_dec #(
          .DATA_W(ITEM_W)
      ) u_dec (
          .data_i (cw_q[b][i][ITEM_W-1:0]),
          .check_i(cw_q[b][i][WORD_CW_W-1:ITEM_W]),
          .data_o (item_data[b][i]),
          .sbe_o  (item_sbe[b][i]),
          .dbe_o  (item_dbe[b][i])
      );
    end

    // Settings of the bank
    always_comb begin
      logic        [      ORDER_W-1:0] order;
      logic        [CLASS_COUNT_W-1:0] classes;
      logic                            softmax;
      int unsigned                     set;
      logic        [   ITEM_COUNT-1:0] used;

      softmax = item_data[b][IDX_XF_CTRL][4];
      order   = item_data[b][IDX_XF_CTRL][2:0];
      classes = item_data[b][IDX_XF_CTRL][10:8];
      if (order < ORDER_W'(ORDER_MIN)) order = ORDER_W'(ORDER_MIN);
      if (order > ORDER_W'(ORDER_MAX)) order = ORDER_W'(ORDER_MAX);
      if (classes == '0) classes = CLASS_COUNT_W'(1);
      if (classes > CLASS_COUNT_W'(NUM_CLASSES)) classes = CLASS_COUNT_W'(NUM_CLASSES);
      set = softmax ? SET_EXP : SET_LOG;

      model_d[b].softmax = softmax;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        model_d[b].active[c] = CLASS_COUNT_W'(c) < classes;
      end

      used = '0;
      used[IDX_XF_CTRL] = 1'b1;
      if (softmax) begin
        used[IDX_EXP_SHAPE] = 1'b1;
        model_d[b].range    = item_data[b][IDX_EXP_SHAPE][SHAPE_W-1:0];
        model_d[b].centre   = item_data[b][IDX_EXP_SHAPE][ITEM_W-1:SHAPE_W];
      end else begin
        used[IDX_LOG_SHAPE] = 1'b1;
        model_d[b].range    = item_data[b][IDX_LOG_SHAPE][SHAPE_W-1:0];
        model_d[b].centre   = item_data[b][IDX_LOG_SHAPE][ITEM_W-1:SHAPE_W];
      end

      for (int k = 0; k < PADE_TERMS; k++) begin
        model_d[b].num[k] = '0;
        model_d[b].den[k] = '0;
        if (ORDER_W'(k) <= order) begin
          model_d[b].num[k] = item_data[b][IDX_COEF+set*PADE_TERMS+k][COEF_W-1:0];
          model_d[b].den[k] = item_data[b][IDX_COEF+(set+1)*PADE_TERMS+k][COEF_W-1:0];
          used[IDX_COEF+set*PADE_TERMS+k] = 1'b1;
          used[IDX_COEF+(set+1)*PADE_TERMS+k] = 1'b1;
        end
      end

      model_d[b].sbe = |(item_sbe[b] & used);
      model_d[b].dbe = |(item_dbe[b] & used);
    end
  end

  // Decoded settings are data and follow the codewords every cycle
  always_ff @(posedge clk_i) begin
    model_q <= model_d;
  end

  assign model_o = model_q;

endmodule
