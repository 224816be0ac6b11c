// Assertions of the sorter, bound into every ashl_sort
module ashl_sort_chk
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic obj_valid_i,
    input logic obj_sof_i,
    input logic obj_eof_i,
    input logic [WORD_IDX_W-1:0] obj_word_i,
    input logic sorted_valid_i,
    input obj_t [NUM_TYPES-1:0][TOP_N-1:0] sorted_top_i,
    input logic load_rd_valid_i,
    input logic [PAIR_W-1:0] load_rdata_i,
    input logic [CHECK_W-1:0] load_rcheck_i
);

  // Rank order and empty ranks
  function automatic logic ranks_ordered(obj_t [NUM_TYPES-1:0][TOP_N-1:0] top);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      for (int unsigned r = 0; r < TOP_N; r++) begin
        if (!top[t][r].valid && top[t][r] != '0) ordered = 1'b0;
        if (r > 0 && top[t][r].valid) begin
          if (!top[t][r-1].valid || top[t][r-1].pt < top[t][r].pt) ordered = 1'b0;
        end
      end
    end
    return ordered;
  endfunction

  // Datapath run history
  logic [LAT_SORT-1:0] run_q;
  logic ran_four;

  always_ff @(posedge clk_i) begin
    run_q <= {run_q[LAT_SORT-2:0], dp_rst_ni};
  end

  assign ran_four = &run_q;

  // Beat framing from the receiver
  a_sof_word :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      obj_valid_i && obj_sof_i |-> obj_word_i == '0);

  a_eof_word :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      obj_valid_i && obj_eof_i |-> obj_word_i == WORD_IDX_W'(FRAME_WORDS - 1));

  a_beats_contiguous :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      obj_valid_i && !obj_eof_i |=> obj_valid_i && obj_word_i == $past(
      obj_word_i
  ) + 1'b1);

  // Output timing
  a_valid_after_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) $past(
      obj_valid_i && obj_eof_i, 4
  ) && ran_four |-> sorted_valid_i);

  a_valid_has_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) sorted_valid_i |-> $past(
      obj_valid_i && obj_eof_i, 4
  ));

  a_ranks_ordered :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) sorted_valid_i |-> ranks_ordered(
      sorted_top_i
  ));

  // Read-back timing
  a_read_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, LOAD_RD_LAT
  ) && !$past(
      load_rd_valid_i, LOAD_RD_LAT
  ) |-> load_rdata_i == '0 && load_rcheck_i == '0);

endmodule

bind ashl_sort ashl_sort_chk u_sort_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dp_rst_ni      (dp_rst_ni),
    .obj_valid_i    (obj.valid),
    .obj_sof_i      (obj.sof),
    .obj_eof_i      (obj.eof),
    .obj_word_i     (obj.word),
    .sorted_valid_i (sorted.valid),
    .sorted_top_i   (sorted.top),
    .load_rd_valid_i(load.request.rd_valid),
    .load_rdata_i   (load.rdata_sort),
    .load_rcheck_i  (load.rcheck_sort)
);
