// Beat framing of a crossing, instantiated by the checkers of the units that take one
module ashl_trk_beat_chk #(
    parameter int unsigned BEATS = 2
) (
    input logic clk_i,
    input logic dp_rst_ni,
    input logic valid_i,
    input logic sof_i,
    input logic eof_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] beat_i
);

  localparam logic [ashl_pkg::WORD_IDX_W-1:0] LastBeat = ashl_pkg::WORD_IDX_W'(BEATS - 1);

  a_sof_beat :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) valid_i && sof_i |-> beat_i == '0);

  a_eof_beat :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      valid_i && eof_i |-> beat_i == LastBeat);

  a_beats_contiguous :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      valid_i && !eof_i |=> valid_i && beat_i == $past(
      beat_i
  ) + 1'b1);

endmodule
