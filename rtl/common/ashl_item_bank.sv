// Two banks of 32-bit model items held as SECDED codewords in flip-flops.
// The load bus writes the bank it names and reads it back at the fixed bus
// latency. Items sit in one or more address ranges and are numbered in range
// order, so a unit sees its items as one array per bank.
module ashl_item_bank
  import ashl_pkg::*;
#(
    parameter int unsigned NUM_RANGES = 1,
    parameter logic [NUM_RANGES-1:0][ITEM_ADDR_W-1:0] RANGE_BASE = '0,
    parameter logic [NUM_RANGES-1:0][ITEM_ADDR_W-1:0] RANGE_LEN = '1,
    parameter int unsigned NUM_ITEMS = 1,
    localparam int unsigned INDEX_W = (NUM_ITEMS > 1) ? $clog2(NUM_ITEMS) : 1
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  load_req_t                                             request_i,
    output logic      [ PAIR_W-1:0]                               rdata_o,
    output logic      [CHECK_W-1:0]                               rcheck_o,
    output logic      [        1:0][NUM_ITEMS-1:0][WORD_CW_W-1:0] cw_o
);

  localparam int unsigned READ_STAGES = LOAD_RD_LAT - 1;

  function automatic int unsigned range_first(int unsigned range);
    int unsigned first = 0;
    for (int unsigned r = 0; r < range; r++) first += 32'(RANGE_LEN[r]);
    return first;
  endfunction

  if (range_first(NUM_RANGES) != NUM_ITEMS) begin : g_bad_ranges
    $error("ashl_item_bank: ranges do not add up to NUM_ITEMS");
  end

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
      wr_q <= request_i.wr_valid;
      rd_q <= request_i.rd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q   <= request_i.bank;
    addr_q   <= request_i.addr;
    wdata_q  <= request_i.wdata[ITEM_W-1:0];
    wcheck_q <= request_i.wcheck;
  end

  // Unused upper half
  logic unused_wdata;
  assign unused_wdata = ^request_i.wdata[PAIR_W-1:ITEM_W];

  // Address decode
  logic               hit;
  logic [INDEX_W-1:0] index;

  always_comb begin
    hit   = 1'b0;
    index = '0;
    for (int unsigned r = 0; r < NUM_RANGES; r++) begin
      if (addr_q >= RANGE_BASE[r] && addr_q - RANGE_BASE[r] < RANGE_LEN[r]) begin
        hit   = 1'b1;
        index = INDEX_W'(range_first(r)) + INDEX_W'(addr_q - RANGE_BASE[r]);
      end
    end
  end

  // Storage, both banks
  logic [1:0][NUM_ITEMS-1:0][WORD_CW_W-1:0] cw_q;

  always_ff @(posedge clk_i) begin
    if (wr_q && hit) begin
      cw_q[bank_q][index] <= {wcheck_q, wdata_q};
    end
  end

  assign cw_o = cw_q;

  // Read-back delay line
  logic [READ_STAGES-1:0][WORD_CW_W-1:0] read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q[0] <= (rd_q && hit) ? cw_q[bank_q][index] : '0;
      for (int unsigned s = 1; s < READ_STAGES; s++) begin
        read_q[s] <= read_q[s-1];
      end
    end
  end

  assign rdata_o  = PAIR_W'(read_q[READ_STAGES-1][ITEM_W-1:0]);
  assign rcheck_o = read_q[READ_STAGES-1][WORD_CW_W-1:ITEM_W];

endmodule
