// Banked OBJ_THRESH codewords of the sorter and their load-bus port
module ashl_sort_items
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_load_if.sort load,
    output logic [1:0][NUM_TYPES-1:0][WORD_CW_W-1:0] cw_o
);

  ashl_item_bank #(
      .NUM_RANGES(1),
      .RANGE_BASE(ITEM_OBJ_THRESH),
      .RANGE_LEN (ITEM_ADDR_W'(NUM_TYPES)),
      .NUM_ITEMS (NUM_TYPES)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(load.request),
      .rdata_o  (load.rdata_sort),
      .rcheck_o (load.rcheck_sort),
      .cw_o     (cw_o)
  );

endmodule
