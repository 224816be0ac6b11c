// Node memory of one engine level, both banks
module ashl_tree_ram #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 53,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              pipe_en_i,
    input  logic              pipe_bank_i,
    input  logic [ADDR_W-1:0] pipe_addr_i,
    input  logic              load_wr_i,
    input  logic              load_rd_i,
    input  logic              load_bank_i,
    input  logic [ADDR_W-1:0] load_addr_i,
    input  logic [ WIDTH-1:0] load_wdata_i,
    output logic [ WIDTH-1:0] pipe_rdata_o,
    output logic [ WIDTH-1:0] load_rdata_o
);

  // Keep only the root and level 1 in flops. Levels 2 and 3 in flops, with their
  // enables and read multiplexers, take 2.5 and 5 times the area of a 128x64
  // macro.
  localparam int unsigned FLOP_LIMIT = 1024;

  logic             pipe_bank_q;
  logic             load_bank_q;
  logic [WIDTH-1:0] rdata       [2];

  // The load bus and the pipeline cannot meet on one memory, because the bus
  // reaches only the shadow bank and the pipeline only the banks of its tokens.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic load_hit;
    logic pipe_hit;

    assign load_hit = (load_wr_i || load_rd_i) && (load_bank_i == b[0]);
    assign pipe_hit = pipe_en_i && (pipe_bank_i == b[0]);

    ashl_ram_sp #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .FLOP_LIMIT(FLOP_LIMIT)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (load_hit || pipe_hit),
        .we_i   (load_hit && load_wr_i),
        .addr_i (load_hit ? load_addr_i : pipe_addr_i),
        .wdata_i(load_wdata_i),
        .rdata_o(rdata[b])
    );
  end

  always_ff @(posedge clk_i) begin
    pipe_bank_q <= pipe_bank_i;
    load_bank_q <= load_bank_i;
  end

  assign pipe_rdata_o = rdata[pipe_bank_q];
  assign load_rdata_o = rdata[load_bank_q];

endmodule
