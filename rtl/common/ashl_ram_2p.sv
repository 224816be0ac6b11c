// Two-port RAM in flops, one write port and one registered read port
module ashl_ram_2p #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // The flow refuses a larger memory, and the platform has no two-port macro we use.
  if (DEPTH * WIDTH > FLOP_LIMIT) begin : g_too_large
    $error("ashl_ram_2p: more than 4096 bits");
  end

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  // A read of the word being written returns its old value.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

endmodule
