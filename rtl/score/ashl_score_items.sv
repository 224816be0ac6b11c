// Banked base scores and generation of the score accumulator, with their load port
module ashl_score_items
  import ashl_pkg::*;
#(
    parameter int unsigned NUM_ITEMS = NUM_CLASSES + 1
) (
    input logic clk_i,
    input logic rst_ni,
    ashl_load_if.score load,
    output logic [1:0][NUM_ITEMS-1:0][WORD_CW_W-1:0] item_cw_o
);

  localparam int unsigned ItemIdxW = $clog2(NUM_ITEMS);
  localparam int unsigned GenItem = NUM_CLASSES;
  localparam int unsigned ReadStages = LOAD_RD_LAT - 1;

  // Load bus entry
  logic                   wr_q;
  logic                   rd_q;
  logic                   bank_q;
  logic [ITEM_ADDR_W-1:0] addr_q;
  logic [     ITEM_W-1:0] wdata_q;
  logic [    CHECK_W-1:0] wcheck_q;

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
  logic                hit;
  logic [ItemIdxW-1:0] index;

  always_comb begin
    hit   = 1'b0;
    index = '0;
    if (addr_q[ITEM_ADDR_W-1:CLASS_W] == ITEM_BASE[ITEM_ADDR_W-1:CLASS_W]) begin
      hit   = 1'b1;
      index = ItemIdxW'(addr_q[CLASS_W-1:0]);
    end else if (addr_q == ITEM_GENERATION) begin
      hit   = 1'b1;
      index = ItemIdxW'(GenItem);
    end
  end

  // Storage, both banks
  logic [1:0][NUM_ITEMS-1:0][WORD_CW_W-1:0] item_cw_q;

  always_ff @(posedge clk_i) begin
    if (wr_q && hit) begin
      item_cw_q[bank_q][index] <= {wcheck_q, wdata_q};
    end
  end

  assign item_cw_o = item_cw_q;

  // Read-back
  logic [ReadStages-1:0][WORD_CW_W-1:0] read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q[0] <= (rd_q && hit) ? item_cw_q[bank_q][index] : '0;
      for (int unsigned s = 1; s < ReadStages; s++) begin
        read_q[s] <= read_q[s-1];
      end
    end
  end

  assign load.rdata_score  = PAIR_W'(read_q[ReadStages-1][ITEM_W-1:0]);
  assign load.rcheck_score = read_q[ReadStages-1][WORD_CW_W-1:ITEM_W];

  // Generation of the active bank
  logic [ITEM_W-1:0] gen_item;
  logic [ GEN_W-1:0] gen_active_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // The error strobes are left open because only crossings count model errors.
  ashl_secded_dec #(
      .DATA_W(ITEM_W)
  ) u_gen_dec (
      .data_i (item_cw_q[!bank_q][GenItem][ITEM_W-1:0]),
      .check_i(item_cw_q[!bank_q][GenItem][WORD_CW_W-1:ITEM_W]),
      .data_o (gen_item),
      .sbe_o  (),
      .dbe_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    gen_active_q <= gen_item[GEN_W-1:0];
  end

  assign load.gen_active = gen_active_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Items are 32 bits wide, so the upper data bits of the bus and the upper
  // half of the generation item carry nothing here.
  logic unused_bits;
  assign unused_bits = ^{load.wdata[PAIR_W-1:ITEM_W], gen_item[ITEM_W-1:GEN_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
