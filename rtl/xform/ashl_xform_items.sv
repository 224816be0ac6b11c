// Banked transform items, held as SECDED codewords in flops and written and
// read back over the load bus. Every cycle both banks are decoded into
// registers, already gated by their order and mode, so the datapath only
// picks a bank per stage. The sbe and dbe bits of a bank cover only the items
// that its crossings use (XF_CTRL, the shape of the mode and the coefficients
// up to the order).
module ashl_xform_items
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
           ashl_load_if.xform       load,
    output xform_model_t      [1:0] model_o
);

  logic         [           1:0][ITEM_COUNT-1:0][WORD_CW_W-1:0] cw;

  // Coefficients use bits 19:0 and the control item only a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    ITEM_W-1:0]                                item_data[2] [ITEM_COUNT];
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ITEM_COUNT-1:0]                                item_sbe [2];
  logic         [ITEM_COUNT-1:0]                                item_dbe [2];
  xform_model_t [           1:0]                                model_d;
  xform_model_t [           1:0]                                model_q;

  // XF_CTRL, shapes, coefficient sets
  ashl_item_bank #(
      .NUM_RANGES(COEF_SETS + 1),
      .RANGE_BASE({COEF_BASE, ITEM_XF_CTRL}),
      .RANGE_LEN ({{COEF_SETS{ITEM_ADDR_W'(PADE_TERMS)}}, ITEM_ADDR_W'(IDX_COEF)}),
      .NUM_ITEMS (ITEM_COUNT)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(load.request),
      .rdata_o  (load.rdata_xform),
      .rcheck_o (load.rcheck_xform),
      .cw_o     (cw)
  );

  // SECDED decode of both banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar i = 0; i < ITEM_COUNT; i++) begin : g_item
      ashl_secded_dec #(
          .DATA_W(ITEM_W)
      ) u_dec (
          .data_i (cw[b][i][ITEM_W-1:0]),
          .check_i(cw[b][i][WORD_CW_W-1:ITEM_W]),
          .data_o (item_data[b][i]),
          .sbe_o  (item_sbe[b][i]),
          .dbe_o  (item_dbe[b][i])
      );
    end

    // Bank settings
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

  // The decoded settings need no reset because they follow the codewords every cycle.
  always_ff @(posedge clk_i) begin
    model_q <= model_d;
  end

  assign model_o = model_q;

endmodule
