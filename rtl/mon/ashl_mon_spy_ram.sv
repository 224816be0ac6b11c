// Spy buffer memories
module ashl_mon_spy_ram
  import ashl_pkg::*;
#(
    localparam int unsigned RingAddrW = 6,
    localparam int unsigned TailW = 2 * NUM_CLASSES * SCORE_W + DEC_WORD_W + GEN_W
) (
    input logic clk_i,

    // Feature beats
    input logic                              feat_we_i,
    input logic [ RingAddrW-1:0]             feat_waddr_i,
    input logic [FEAT_UNITS-1:0][FEAT_W-1:0] feat_wdata_i,

    // Record tails
    input logic             tail_we_i,
    input logic [      3:0] tail_waddr_i,
    input logic [TailW-1:0] tail_wdata_i,

    // Word reads
    input  logic                  read_i,
    input  logic [ RingAddrW-1:0] read_ring_i,
    input  logic [           3:0] read_tail_i,
    input  logic [           5:0] read_word_i,
    output logic [AXI_DATA_W-1:0] rdata_o
);

  localparam int unsigned Macros = FEAT_UNITS * FEAT_W / LANE_W;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned TailWords = TailW / AXI_DATA_W + 1;

  // Feature ring in macros
  logic [Macros-1:0][LANE_W-1:0] macro_rdata;
  logic [Macros-1:0]             macro_read;
  logic [       2:0]             read_macro;

  assign read_macro = read_word_i[3:1];

  for (genvar m = 0; m < Macros; m++) begin : g_macro
    assign macro_read[m] = read_i && read_word_i < 6'(NUM_FEATURES / 2) && read_macro == 3'(m);

    ashl_ram_sp #(
        .DEPTH(MacroDepth),
        .WIDTH(LANE_W)
    ) u_ring (
        .clk_i  (clk_i),
        .en_i   (feat_we_i || macro_read[m]),
        .we_i   (feat_we_i),
        .addr_i (7'(feat_we_i ? feat_waddr_i : read_ring_i)),
        .wdata_i(feat_wdata_i[4*m+:4]),
        .rdata_o(macro_rdata[m])
    );
  end

  // Record tails in flops
  logic [TailW-1:0] tail_rdata;
  logic             tail_read;

  assign tail_read = read_i && read_word_i >= 6'(NUM_FEATURES / 2);

  ashl_ram_sp #(
      .DEPTH(SPY_RECORDS),
      .WIDTH(TailW)
  ) u_tail (
      .clk_i  (clk_i),
      .en_i   (tail_we_i || tail_read),
      .we_i   (tail_we_i),
      .addr_i (tail_we_i ? tail_waddr_i : read_tail_i),
      .wdata_i(tail_wdata_i),
      .rdata_o(tail_rdata)
  );

  // Delayed word select
  logic [5:0] word_q;

  always_ff @(posedge clk_i) begin
    if (read_i) word_q <= read_word_i;
  end

  logic [TailWords-1:0][AXI_DATA_W-1:0] tail_words;

  assign tail_words = (TailWords * AXI_DATA_W)'(tail_rdata);

  always_comb begin
    if (word_q < 6'(NUM_FEATURES / 2)) begin
      rdata_o = macro_rdata[word_q[3:1]][AXI_DATA_W*word_q[0]+:AXI_DATA_W];
    end else begin
      rdata_o = tail_words[word_q[2:0]];
    end
  end

endmodule
