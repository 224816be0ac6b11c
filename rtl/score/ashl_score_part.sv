// Partial-score output of the cascade build. Every crossing leaves in three
// beats at T0 + 37 to T0 + 39: its ID, flags and generation, then the exact
// sums of classes 0 and 1, then of classes 2 and 3. Classes at or above the
// class count are sent as zero, so we keep our own copy of the XF_CTRL item,
// written from the load bus like the transform's and never read back.
module ashl_score_part
  import ashl_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    dp_rst_ni,
    input  logic                                    load_wr_i,
    input  logic                                    load_bank_i,
    input  logic      [ITEM_ADDR_W-1:0]             load_addr_i,
    input  logic      [     ITEM_W-1:0]             load_wdata_i,
    input  logic      [    CHECK_W-1:0]             load_wcheck_i,
    input  logic                                    esum_valid_i,
    input  xing_ctx_t                               esum_ctx_i,
    input  logic                                    base_dbe_i,
    input  logic      [      GEN_W-1:0]             gen_i,
    input  logic      [NUM_CLASSES-1:0][XSUM_W-1:0] xsum_i,
    output logic                                    casc_out_valid_o,
    output logic      [     CASC_W-1:0]             casc_out_data_o
);

  localparam int unsigned ClassCountW = 3;

  // XF_CTRL copy
  logic [       1:0][0:0][WORD_CW_W-1:0] ctrl_cw;
  logic [ITEM_W-1:0]                     ctrl_item;

  /* verilator lint_off PINCONNECTEMPTY */
  // The read-back and the error strobes stay with the transform's own copy.
  ashl_item_bank #(
      .NUM_RANGES(1),
      .RANGE_BASE(ITEM_XF_CTRL),
      .RANGE_LEN (ITEM_ADDR_W'(1)),
      .NUM_ITEMS (1)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_wr_i    (load_wr_i),
      .load_rd_i    (1'b0),
      .load_bank_i  (load_bank_i),
      .load_addr_i  (load_addr_i),
      .load_wdata_i (load_wdata_i),
      .load_wcheck_i(load_wcheck_i),
      .rdata_o      (),
      .rcheck_o     (),
      .cw_o         (ctrl_cw)
  );

  ashl_secded_dec #(
      .DATA_W(ITEM_W)
  ) u_ctrl_dec (
      .data_i (ctrl_cw[esum_ctx_i.bank][0][ITEM_W-1:0]),
      .check_i(ctrl_cw[esum_ctx_i.bank][0][WORD_CW_W-1:ITEM_W]),
      .data_o (ctrl_item),
      .sbe_o  (),
      .dbe_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Classes below the count
  logic [ClassCountW-1:0] classes;
  logic [NUM_CLASSES-1:0] active;

  always_comb begin
    classes = ctrl_item[10:8];
    if (classes == '0) classes = ClassCountW'(1);
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      active[c] = ClassCountW'(c) < classes;
    end
  end

  // Beat 0 fields, then the sums one cycle later
  logic                   p1_valid;
  logic                   p2_valid;
  logic                   p3_valid;
  logic [     CASC_W-1:0] p1_beat;
  logic [NUM_CLASSES-1:0] p1_active;
  logic [NUM_CLASSES-1:0] p2_active;
  logic [     CASC_W-1:0] p2_beat;
  logic [     CASC_W-1:0] p3_beat;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p1_valid <= esum_valid_i;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_beat <= '0;
    p1_beat[XID_W-1:0] <= esum_ctx_i.xid;
    p1_beat[CASC_FLAGS_LSB+:FLAG_W] <=
        (esum_ctx_i.flags | FLAG_W'(base_dbe_i) << FLAG_MODEL) & CASC_SENT_FLAGS;
    p1_beat[CASC_GEN_LSB+:GEN_W] <= gen_i;
    p1_active <= active;
    p2_active <= p1_active;
  end

  always_comb begin
    p2_beat = '0;
    p2_beat[CASC_BEAT_LSB+:2] = 2'd1;
    p2_beat[XSUM_W-1:0] = p2_active[0] ? xsum_i[0] : '0;
    p2_beat[2*XSUM_W-1:XSUM_W] = p2_active[1] ? xsum_i[1] : '0;
  end

  always_ff @(posedge clk_i) begin
    p3_beat <= '0;
    p3_beat[CASC_BEAT_LSB+:2] <= 2'd2;
    p3_beat[XSUM_W-1:0] <= p2_active[2] ? xsum_i[2] : '0;
    p3_beat[2*XSUM_W-1:XSUM_W] <= p2_active[3] ? xsum_i[3] : '0;
  end

  // Port
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      casc_out_valid_o <= 1'b0;
    end else begin
      casc_out_valid_o <= p1_valid || p2_valid || p3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid) begin
      casc_out_data_o <= p1_beat;
    end else if (p2_valid) begin
      casc_out_data_o <= p2_beat;
    end else begin
      casc_out_data_o <= p3_beat;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the class count of XF_CTRL matters here.
  logic unused_bits;
  assign unused_bits = ^{ctrl_item[ITEM_W-1:11], ctrl_item[7:0], esum_ctx_i.sbe};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
