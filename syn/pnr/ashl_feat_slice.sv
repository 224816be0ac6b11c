// Feature former slice for layout: a few feature units and their definition items
module ashl_feat_slice
  import ashl_pkg::*;
#(
    parameter int unsigned UNITS = 2
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [            3:0]              stage_en_i,
    input  logic                                def_en_i,
    input  logic                                def_beat_i,
    input  logic                                def_bank_i,
    input  obj_t [  NUM_TYPES-1:0][  TOP_N-1:0] top_i,
    input  logic [  NUM_TYPES-1:0][  SUM_W-1:0] sum_i,
    input  logic [  NUM_TYPES-1:0][COUNT_W-1:0] count_i,
    input  logic                                load_wr_valid_i,
    input  logic                                load_rd_valid_i,
    input  logic                                load_bank_i,
    input  logic [ITEM_ADDR_W-1:0]              load_addr_i,
    input  logic [     ITEM_W-1:0]              load_wdata_i,
    input  logic [    CHECK_W-1:0]              load_wcheck_i,
    output logic [     PAIR_W-1:0]              load_rdata_o,
    output logic [    CHECK_W-1:0]              load_rcheck_o,
    output logic [      UNITS-1:0]              sbe_o,
    output logic [      UNITS-1:0]              dbe_o,
    output logic [      UNITS-1:0][ FEAT_W-1:0] feature_o
);

  localparam int unsigned NumItems = 2 * FEAT_BEATS * UNITS;

  // Items in the order of the full former, with FEAT_UNITS replaced by UNITS
  logic [1:0][NumItems-1:0][WORD_CW_W-1:0] def_cw;

  // Load bus request, widened from the one-word data pins
  load_req_t load_request;

  assign load_request = '{
          wr_valid: load_wr_valid_i,
          rd_valid: load_rd_valid_i,
          bank: load_bank_i,
          addr: load_addr_i,
          wdata: PAIR_W'(load_wdata_i),
          wcheck: load_wcheck_i
      };

  ashl_item_bank #(
      .NUM_RANGES(1),
      .RANGE_BASE(ITEM_FEATDEF),
      .RANGE_LEN (ITEM_ADDR_W'(NumItems)),
      .NUM_ITEMS (NumItems)
  ) u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(load_request),
      .rdata_o  (load_rdata_o),
      .rcheck_o (load_rcheck_o),
      .cw_o     (def_cw)
  );

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    logic [1:0][FEAT_BEATS-1:0][WORD_CW_W-1:0] def_a;
    logic [1:0][FEAT_BEATS-1:0][WORD_CW_W-1:0] def_b;

    for (genvar k = 0; k < 2; k++) begin : g_bank
      for (genvar b = 0; b < FEAT_BEATS; b++) begin : g_beat
        assign def_a[k][b] = def_cw[k][2*(b*UNITS+u)];
        assign def_b[k][b] = def_cw[k][2*(b*UNITS+u)+1];
      end
    end

    ashl_feat_unit u_unit (
        .clk_i     (clk_i),
        .stage_en_i(stage_en_i),
        .def_en_i  (def_en_i),
        .def_beat_i(def_beat_i),
        .def_bank_i(def_bank_i),
        .top_i     (top_i),
        .sum_i     (sum_i),
        .count_i   (count_i),
        .def_a_i   (def_a),
        .def_b_i   (def_b),
        .sbe_o     (sbe_o[u]),
        .dbe_o     (dbe_o[u]),
        .feature_o (feature_o[u])
    );
  end

endmodule
