// Unpacker and sorter. We register the receiver beats, zero the empty slots
// and hand each object type to an ashl_sort_type, which ranks the objects and
// sums them against the thresholds in the bank of the crossing.
module ashl_sort
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_obj_if.snk obj,
    ashl_load_if.sort load,
    ashl_sorted_if.src sorted
);

  // Beat entry
  logic in_valid_q;
  logic in_first_q;
  logic in_last_q;
  logic [WORD_IDX_W-1:0] in_word_q;
  crossing_ctx_t in_ctx_q;
  obj_t [NUM_LANES-1:0] in_obj_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= obj.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (obj.valid) begin
      in_first_q <= obj.sof;
      in_last_q  <= obj.eof;
      in_word_q  <= obj.word;
      in_ctx_q   <= obj.ctx;
      for (int unsigned n = 0; n < NUM_LANES; n++) begin
        in_obj_q[n] <= obj.obj[n].valid ? obj.obj[n] : '0;
      end
    end
  end

  // Threshold items
  logic [1:0][NUM_TYPES-1:0][WORD_CW_W-1:0] thresh_cw;
  logic [NUM_TYPES-1:0][ITEM_W-1:0] thresh;
  logic [NUM_TYPES-1:0] thresh_sbe;
  logic [NUM_TYPES-1:0] thresh_dbe;

  ashl_sort_items u_items (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load  (load),
      .cw_o  (thresh_cw)
  );

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_thresh
    ashl_secded_dec #(
        .DATA_W(ITEM_W)
    ) u_dec (
        .data_i (thresh_cw[in_ctx_q.bank][t][ITEM_W-1:0]),
        .check_i(thresh_cw[in_ctx_q.bank][t][WORD_CW_W-1:ITEM_W]),
        .data_o (thresh[t]),
        .sbe_o  (thresh_sbe[t]),
        .dbe_o  (thresh_dbe[t])
    );
  end

  // Per-type ranking
  obj_t [NUM_TYPES-1:0][  TOP_N-1:0] type_top;
  logic [NUM_TYPES-1:0][  SUM_W-1:0] type_sum;
  logic [NUM_TYPES-1:0][COUNT_W-1:0] type_count;

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_type
    ashl_sort_type u_type (
        .clk_i         (clk_i),
        .dp_rst_ni     (dp_rst_ni),
        .beat_valid_i  (in_valid_q),
        .beat_first_i  (in_first_q),
        .beat_last_i   (in_last_q),
        .word_i        (in_word_q),
        .obj_i         (in_obj_q[t*LANES_PER_TYPE+:LANES_PER_TYPE]),
        .sum_thresh_i  (thresh[t][PT_W-1:0]),
        .count_thresh_i(thresh[t][2*PT_W-1:PT_W]),
        .top_o         (type_top[t]),
        .sum_o         (type_sum[t]),
        .count_o       (type_count[t])
    );
  end

  // Crossing context and threshold errors
  crossing_ctx_t tail_ctx_q;
  logic tail_valid_q;
  logic place_valid_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      tail_valid_q  <= 1'b0;
      place_valid_q <= 1'b0;
    end else begin
      tail_valid_q  <= in_valid_q && in_last_q;
      place_valid_q <= tail_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q && in_last_q) begin
      tail_ctx_q <= in_ctx_q;
      tail_ctx_q.flags[FLAG_MODEL] <= in_ctx_q.flags[FLAG_MODEL] || (|thresh_dbe);
      tail_ctx_q.sbe <= in_ctx_q.sbe || (|thresh_sbe);
    end
  end

  // Output register
  logic out_valid_q;
  crossing_ctx_t out_ctx_q;
  obj_t [NUM_TYPES-1:0][TOP_N-1:0] out_top_q;
  logic [NUM_TYPES-1:0][SUM_W-1:0] out_sum_q;
  logic [NUM_TYPES-1:0][COUNT_W-1:0] out_count_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= place_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (place_valid_q) begin
      out_ctx_q   <= tail_ctx_q;
      out_top_q   <= type_top;
      out_sum_q   <= type_sum;
      out_count_q <= type_count;
    end
  end

  assign sorted.valid = out_valid_q;
  assign sorted.ctx   = out_ctx_q;
  assign sorted.top   = out_top_q;
  assign sorted.sum   = out_sum_q;
  assign sorted.count = out_count_q;

endmodule
