// Top-8 selection, pT sum and count of one object type. Even and odd words
// feed two running lists, which gives each list two cycles per update, and the
// last word is merged with both lists in one wide merge. The sum and count run
// on the same beats in a short pipeline beside the lists.
module ashl_sort_type
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    input logic beat_valid_i,
    input logic beat_first_i,
    input logic beat_last_i,
    input logic [WORD_IDX_W-1:0] word_i,
    input obj_t [LANES_PER_TYPE-1:0] obj_i,
    input logic [PT_W-1:0] sum_thresh_i,
    input logic [PT_W-1:0] count_thresh_i,
    output obj_t [TOP_N-1:0] top_o,
    output logic [SUM_W-1:0] sum_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PartSumW = PT_W + $clog2(LANES_PER_TYPE);
  localparam int unsigned PartCountW = $clog2(LANES_PER_TYPE + 1);

  // Beat decode
  logic even_beat;
  logic odd_beat;
  logic first_pair;
  logic [LANES_PER_TYPE-1:0][SLOT_IDX_W-1:0] slot;

  assign even_beat  = beat_valid_i && !beat_last_i && !word_i[0];
  assign odd_beat   = beat_valid_i && !beat_last_i && word_i[0];
  assign first_pair = (word_i >> 1) == '0;

  for (genvar k = 0; k < LANES_PER_TYPE; k++) begin : g_slot
    assign slot[k] = SLOT_IDX_W'(word_i) * SLOT_IDX_W'(LANES_PER_TYPE) + SLOT_IDX_W'(k);
  end

  // Running lists
  obj_t [1:0][TOP_N-1:0] list_obj_q;
  logic [1:0][TOP_N-1:0][SLOT_IDX_W-1:0] list_slot_q;
  obj_t [1:0][TOP_N-1:0] merged_obj;
  logic [1:0][TOP_N-1:0][SLOT_IDX_W-1:0] merged_slot;
  logic [1:0] list_beat;
  logic [1:0] list_update_q;

  assign list_beat = {odd_beat, even_beat};

  for (genvar p = 0; p < 2; p++) begin : g_list
    ashl_sort_merge #(
        .LISTS(1)
    ) u_merge (
        .clk_i      (clk_i),
        .capture_i  (list_beat[p]),
        .clear_i    (first_pair),
        .list_obj_i (list_obj_q[p]),
        .list_slot_i(list_slot_q[p]),
        .new_obj_i  (obj_i),
        .new_slot_i (slot),
        .top_obj_o  (merged_obj[p]),
        .top_slot_o (merged_slot[p])
    );

    always_ff @(posedge clk_i) begin
      if (list_update_q[p]) begin
        list_obj_q[p]  <= merged_obj[p];
        list_slot_q[p] <= merged_slot[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      list_update_q <= '0;
    end else begin
      list_update_q <= list_beat;
    end
  end

  // Last word of the crossing
  logic tail_valid_q;
  obj_t [LANES_PER_TYPE-1:0] tail_obj_q;
  logic [LANES_PER_TYPE-1:0][SLOT_IDX_W-1:0] tail_slot_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      tail_valid_q <= 1'b0;
    end else begin
      tail_valid_q <= beat_valid_i && beat_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && beat_last_i) begin
      tail_obj_q  <= obj_i;
      tail_slot_q <= slot;
    end
  end

  // Final merge
  // We read the lists live in both cycles of the merge. This is safe for
  // back-to-back crossings because the next crossing writes the even list at the
  // end of the placement cycle at the earliest, and the odd list later.
  logic [TOP_N-1:0][SLOT_IDX_W-1:0] final_slot;

  ashl_sort_merge #(
      .LISTS(2)
  ) u_final (
      .clk_i      (clk_i),
      .capture_i  (tail_valid_q),
      .clear_i    (1'b0),
      .list_obj_i (list_obj_q),
      .list_slot_i(list_slot_q),
      .new_obj_i  (tail_obj_q),
      .new_slot_i (tail_slot_q),
      .top_obj_o  (top_o),
      .top_slot_o (final_slot)
  );

  // Threshold compare
  logic cut_valid_q;
  logic cut_first_q;
  logic [LANES_PER_TYPE-1:0][PT_W-1:0] cut_pt_q;
  logic [LANES_PER_TYPE-1:0] cut_count_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      cut_valid_q <= 1'b0;
    end else begin
      cut_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      cut_first_q <= beat_first_i;
      for (int unsigned k = 0; k < LANES_PER_TYPE; k++) begin
        cut_pt_q[k]    <= (obj_i[k].valid && obj_i[k].pt > sum_thresh_i) ? obj_i[k].pt : '0;
        cut_count_q[k] <= obj_i[k].valid && obj_i[k].pt > count_thresh_i;
      end
    end
  end

  // Word partial sums
  logic word_valid_q;
  logic word_first_q;
  logic [PartSumW-1:0] word_sum_q;
  logic [PartCountW-1:0] word_count_q;
  logic [PartSumW-1:0] part_sum;
  logic [PartCountW-1:0] part_count;

  always_comb begin
    part_sum   = '0;
    part_count = '0;
    for (int unsigned k = 0; k < LANES_PER_TYPE; k++) begin
      part_sum   = part_sum + PartSumW'(cut_pt_q[k]);
      part_count = part_count + PartCountW'(cut_count_q[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= cut_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_valid_q) begin
      word_first_q <= cut_first_q;
      word_sum_q   <= part_sum;
      word_count_q <= part_count;
    end
  end

  // Crossing totals
  logic [  SUM_W-1:0] sum_q;
  logic [COUNT_W-1:0] count_q;

  assign sum_o   = (word_first_q ? '0 : sum_q) + SUM_W'(word_sum_q);
  assign count_o = (word_first_q ? '0 : count_q) + COUNT_W'(word_count_q);

  always_ff @(posedge clk_i) begin
    if (word_valid_q) begin
      sum_q   <= sum_o;
      count_q <= count_o;
    end
  end

  // Unused final slots
  logic unused_final_slot;
  assign unused_final_slot = ^final_slot;

endmodule
