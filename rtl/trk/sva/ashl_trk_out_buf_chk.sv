// Assertions for the output controller's frame buffer
module ashl_trk_out_buf_chk #(
    parameter  int unsigned DEPTH  = 12,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk_i,
    input logic              dp_rst_ni,
    input logic              push_i,
    input logic              pop_i,
    input logic              read_i,
    input logic              full,
    input logic              empty_o,
    input logic              do_push,
    input logic              do_pop,
    input logic [ADDR_W-1:0] write_q,
    input logic [ADDR_W-1:0] read_q
);

  // Entries written and not yet popped
  logic [DEPTH-1:0] pending;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      pending <= '0;
    end else begin
      if (do_pop) pending[read_q] <= 1'b0;
      if (do_push) pending[write_q] <= 1'b1;
    end
  end

  // No entry is overwritten before it is released, and no result finds the buffer full
  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      do_push |-> !pending[write_q] || (do_pop && (read_q == write_q)));

  a_room_for_result :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) push_i |-> !full || pop_i);

  a_pop_pending :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) do_pop |-> pending[read_q]);

  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) empty_o == (pending == '0));

  a_read_with_pop :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) read_i |-> pop_i && !empty_o);

  a_write_in_range :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      (write_q < ADDR_W'(DEPTH)) && (read_q < ADDR_W'(DEPTH)));

endmodule

bind ashl_trk_out_buf ashl_trk_out_buf_chk #(
    .DEPTH(DEPTH)
) u_buf_chk (
    .clk_i    (clk_i),
    .dp_rst_ni(dp_rst_ni),
    .push_i   (push_i),
    .pop_i    (pop_i),
    .read_i   (read_i),
    .full     (full),
    .empty_o  (empty_o),
    .do_push  (do_push),
    .do_pop   (do_pop),
    .write_q  (write_q),
    .read_q   (read_q)
);
