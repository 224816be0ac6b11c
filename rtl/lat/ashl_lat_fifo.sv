// Small flop FIFO
module ashl_lat_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [WIDTH-1:0] data_i,
    input  logic             pop_i,
    output logic [WIDTH-1:0] head_o,
    output logic             empty_o
);

  localparam int unsigned PtrW = $clog2(DEPTH);

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [PtrW:0] write_q;
  logic [PtrW:0] read_q;
  logic full;
  logic do_push;
  logic do_pop;

  assign empty_o = (write_q == read_q);
  assign full    = (write_q[PtrW-1:0] == read_q[PtrW-1:0]) && (write_q[PtrW] != read_q[PtrW]);
  assign do_push = push_i && (!full || pop_i);
  assign do_pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
    end else begin
      if (do_push) begin
        write_q <= write_q + 1'b1;
      end
      if (do_pop) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_push) begin
      entry_q[write_q[PtrW-1:0]] <= data_i;
    end
  end

  assign head_o = entry_q[read_q[PtrW-1:0]];

endmodule
