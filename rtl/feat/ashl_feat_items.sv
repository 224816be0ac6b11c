// Banked FEATDEF codewords of the feature former and their load-bus port
module ashl_feat_items
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_load_if.feat load,
    output logic [1:0][2*NUM_FEATURES-1:0][WORD_CW_W-1:0] cw_o
);

  ashl_item_bank #(
      .NUM_RANGES(1),
      .RANGE_BASE(ITEM_FEATDEF),
      .RANGE_LEN (ITEM_ADDR_W'(2 * NUM_FEATURES)),
      .NUM_ITEMS (2 * NUM_FEATURES)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(load.request),
      .rdata_o  (load.rdata_feat),
      .rcheck_o (load.rcheck_feat),
      .cw_o     (cw_o)
  );

endmodule
