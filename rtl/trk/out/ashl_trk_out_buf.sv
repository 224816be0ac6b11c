// Frame buffer of the output controller, a queue of selector results
// The head fields are read straight from flops for the release decision, and
// the tracks of the head are read in the release cycle and held until the next.
module ashl_trk_out_buf
  import ashl_trk_pkg::*;
#(
    parameter  int unsigned DEPTH  = OUT_BUF_DEPTH,
    parameter  int unsigned HEAD_W = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                    clk_i,
    input  logic                    dp_rst_ni,
    input  logic                    push_i,
    input  logic   [    HEAD_W-1:0] head_i,
    input  track_t [NUM_TRACKS-1:0] track_i,
    input  logic                    pop_i,
    input  logic                    read_i,
    output logic   [    HEAD_W-1:0] head_o,
    output logic                    empty_o,
    output track_t [NUM_TRACKS-1:0] track_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam logic [ADDR_W-1:0] LastEntry = ADDR_W'(DEPTH - 1);

  logic [ADDR_W-1:0] write_q;
  logic [ADDR_W-1:0] read_q;
  logic [CountW-1:0] count_q;
  logic              full;
  logic              do_push;
  logic              do_pop;

  assign empty_o = (count_q == '0);
  assign full    = (count_q == CountW'(DEPTH));

  // A result that finds the buffer full is dropped, and its crossing will
  // leave as a default frame.
  assign do_push = push_i && (!full || pop_i);
  assign do_pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        write_q <= (write_q == LastEntry) ? '0 : write_q + 1'b1;
      end
      if (do_pop) begin
        read_q <= (read_q == LastEntry) ? '0 : read_q + 1'b1;
      end
      count_q <= count_q + CountW'(do_push) - CountW'(do_pop);
    end
  end

  // Head fields
  logic [HEAD_W-1:0] head_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (do_push) begin
      head_q[write_q] <= head_i;
    end
  end

  assign head_o = head_q[read_q];

  // Tracks, one memory per track slot
  for (genvar t = 0; t < NUM_TRACKS; t++) begin : g_track
    ashl_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(TRACK_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (do_push),
        .waddr_i(write_q),
        .wdata_i(track_i[t]),
        .re_i   (read_i),
        .raddr_i(read_q),
        .rdata_o(track_o[t])
    );
  end

endmodule
