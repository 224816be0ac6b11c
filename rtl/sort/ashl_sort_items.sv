// Banked OBJ_THRESH codewords of the sorter and their load-bus port
module ashl_sort_items
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_load_if.sort load,
    output logic [1:0][NUM_TYPES-1:0][WORD_CW_W-1:0] cw_o
);

  localparam int unsigned TypeW = $clog2(NUM_TYPES);
  localparam int unsigned ReadStages = LOAD_RD_LAT - 1;

  // Load bus entry
  logic wr_q;
  logic rd_q;
  logic bank_q;
  logic [ITEM_ADDR_W-1:0] addr_q;
  logic [ITEM_W-1:0] wdata_q;
  logic [CHECK_W-1:0] wcheck_q;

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
  logic hit;
  logic [TypeW-1:0] index;

  assign hit   = addr_q[ITEM_ADDR_W-1:TypeW] == ITEM_OBJ_THRESH[ITEM_ADDR_W-1:TypeW];
  assign index = addr_q[TypeW-1:0];

  // Storage, both banks
  logic [1:0][NUM_TYPES-1:0][WORD_CW_W-1:0] cw_q;

  always_ff @(posedge clk_i) begin
    if (wr_q && hit) begin
      cw_q[bank_q][index] <= {wcheck_q, wdata_q};
    end
  end

  assign cw_o = cw_q;

  // Read-back, taken when the request arrives and delayed to its slot
  logic [ReadStages-1:0][WORD_CW_W-1:0] read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[ReadStages-2:0], (rd_q && hit) ? cw_q[bank_q][index] : {WORD_CW_W{1'b0}}};
    end
  end

  assign load.rdata_sort  = PAIR_W'(read_q[ReadStages-1][ITEM_W-1:0]);
  assign load.rcheck_sort = read_q[ReadStages-1][WORD_CW_W-1:ITEM_W];

  logic unused_load;
  assign unused_load = ^load.wdata[PAIR_W-1:ITEM_W];

endmodule
