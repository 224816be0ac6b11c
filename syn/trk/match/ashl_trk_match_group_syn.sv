// Flat-port shell around one lane group of the pattern matcher, for synthesis and lint
module ashl_trk_match_group_syn
  import ashl_trk_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic start_i,
    input logic bank_i,
    input logic [PATTERN_IDX_W:0] count_i,
    input logic six_i,
    input logic [NUM_LAYERS-1:0][WIDE_W-1:0] map_i,
    input logic load_write_i,
    input logic load_read_i,
    input logic load_bank_i,
    input logic [PATTERN_IDX_W-1:0] load_index_i,
    input logic [PATTERN_CW_W-1:0] load_word_i,
    output logic [PATTERN_CW_W-1:0] load_word_o,
    output logic [LANES-1:0] look_match_o,
    output logic look_sbe_o,
    output logic look_dbe_o,
    output logic [LANES-1:0] pack_valid_o,
    output logic [LANES-1:0][$clog2(LANES)-1:0] pack_lane_o,
    output pattern_t [LANES-1:0] pack_word_o,
    output logic [LANES-1:0][NUM_LAYERS-1:0] pack_hits_o
);

  ashl_trk_match_group #(
      .GROUP(0),
      .LANES(LANES)
  ) u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_ni),
      .start_i     (start_i),
      .bank_i      (bank_i),
      .count_i     (count_i),
      .six_i       (six_i),
      .map_i       (map_i),
      .load_write_i(load_write_i),
      .load_read_i (load_read_i),
      .load_bank_i (load_bank_i),
      .load_index_i(load_index_i),
      .load_word_i (load_word_i),
      .load_word_o (load_word_o),
      .look_match_o(look_match_o),
      .look_sbe_o  (look_sbe_o),
      .look_dbe_o  (look_dbe_o),
      .pack_valid_o(pack_valid_o),
      .pack_lane_o (pack_lane_o),
      .pack_word_o (pack_word_o),
      .pack_hits_o (pack_hits_o)
  );

endmodule
