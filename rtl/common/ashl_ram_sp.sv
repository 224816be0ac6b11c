// One-port RAM in flops or a macro
module ashl_ram_sp #(
    parameter  int unsigned DEPTH      = 16,
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned FLOP_LIMIT = 4096,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned NARROW_W = 64;
  localparam int unsigned WIDE_W = 256;
  localparam int unsigned MACRO_W = (WIDTH <= NARROW_W) ? NARROW_W : WIDE_W;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= mem[addr_i];
      end
    end
  end else begin : g_macro
    logic [MACRO_W-1:0] macro_wdata;
    logic [MACRO_W-1:0] macro_rdata;

    assign macro_wdata = MACRO_W'(wdata_i);
    assign rdata_o = macro_rdata[WIDTH-1:0];

    // Any shape other than those below stops elaboration, because only they exist as macros.
    if (DEPTH <= 128 && WIDTH <= NARROW_W) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(7'(addr_i)),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else if (DEPTH <= 256 && WIDTH <= NARROW_W) begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(8'(addr_i)),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else if (DEPTH <= 64 && WIDTH <= WIDE_W) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(6'(addr_i)),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else begin : g_unsupported
      $error("ashl_ram_sp: no macro for this shape");
    end

    if (WIDTH < MACRO_W) begin : g_unused
      logic unused_rdata;
      assign unused_rdata = ^macro_rdata[MACRO_W-1:WIDTH];
    end
  end

endmodule
