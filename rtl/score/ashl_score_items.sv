// Banked base scores and generation of the score accumulator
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

  localparam int unsigned GenItem = NUM_CLASSES;

  // BASE[0..3] then GENERATION
  ashl_item_bank #(
      .NUM_RANGES(2),
      .RANGE_BASE({ITEM_GENERATION, ITEM_BASE}),
      .RANGE_LEN ({ITEM_ADDR_W'(1), ITEM_ADDR_W'(NUM_CLASSES)}),
      .NUM_ITEMS (NUM_ITEMS)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(load.request),
      .rdata_o  (load.rdata_score),
      .rcheck_o (load.rcheck_score),
      .cw_o     (item_cw_o)
  );

  // Active bank generation
  // We decode the bank that the load bus does not name, which is the active one.
  logic              shadow_q;
  logic [ITEM_W-1:0] gen_item;
  logic [ GEN_W-1:0] gen_active_q;

  always_ff @(posedge clk_i) begin
    shadow_q <= load.request.bank;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The error strobes are left open because only crossings count model errors.
  ashl_secded_dec #(
      .DATA_W(ITEM_W)
  ) u_gen_dec (
      .data_i (item_cw_o[!shadow_q][GenItem][ITEM_W-1:0]),
      .check_i(item_cw_o[!shadow_q][GenItem][WORD_CW_W-1:ITEM_W]),
      .data_o (gen_item),
      .sbe_o  (),
      .dbe_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    gen_active_q <= gen_item[GEN_W-1:0];
  end

  assign load.gen_active = gen_active_q;

  // Unused generation bits
  logic unused_gen;
  assign unused_gen = ^gen_item[ITEM_W-1:GEN_W];

endmodule
