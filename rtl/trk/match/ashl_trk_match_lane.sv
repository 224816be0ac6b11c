// One matcher lane. The lane keeps pattern 128b + LANE of beat b for both banks
// in flip-flops, reads the word of each beat from the crossing's bank, decodes
// it a cycle later and looks its six superstrips up in the group's widened hit
// maps in the third cycle.
module ashl_trk_match_lane
  import ashl_trk_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk_i,
    input logic write_i,
    input logic write_bank_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] write_beat_i,
    input logic [PATTERN_CW_W-1:0] write_word_i,
    input logic read_bank_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] read_beat_i,
    output logic [PATTERN_CW_W-1:0] read_word_o,
    input logic fetch_bank_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] fetch_beat_i,
    input logic [PATTERN_IDX_W:0] fetch_count_i,
    input logic decode_six_i,
    input logic [NUM_LAYERS-1:0][WIDE_W-1:0] map_i,
    output logic decode_sbe_o,
    output logic decode_dbe_o,
    output logic look_match_o,
    output logic [NUM_LAYERS-1:0] look_hits_o,
    output pattern_t look_word_o
);

  localparam int unsigned LaneW = $clog2(NUM_MATCH_LANES);
  localparam int unsigned LayerCountW = $clog2(NUM_LAYERS + 1);

  // Pattern words
  logic [1:0][MATCH_BEATS-1:0][PATTERN_CW_W-1:0] store_q;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      store_q[write_bank_i][write_beat_i] <= write_word_i;
    end
  end

  assign read_word_o = store_q[read_bank_i][read_beat_i];

  // Fetch
  // A pattern at or above the count is not in use, so it neither matches nor
  // reports a SECDED error.
  logic [PATTERN_CW_W-1:0] word_q;
  logic word_used_q;

  always_ff @(posedge clk_i) begin
    word_q <= store_q[fetch_bank_i][fetch_beat_i];
    word_used_q <= (PATTERN_IDX_W + 1)'({fetch_beat_i, LaneW'(LANE)}) < fetch_count_i;
  end

  // Decode
  logic [PATTERN_DATA_W-1:0] word_data;
  logic word_sbe;
  logic word_dbe;

  ashl_secded_dec #(
      .DATA_W(PATTERN_DATA_W)
  ) u_dec (
      .data_i (word_q[PATTERN_DATA_W-1:0]),
      .check_i(word_q[PATTERN_CW_W-1:PATTERN_DATA_W]),
      .data_o (word_data),
      .sbe_o  (word_sbe),
      .dbe_o  (word_dbe)
  );

  pattern_t decode_word_q;
  logic decode_used_q;
  logic decode_sbe_q;
  logic decode_dbe_q;

  always_ff @(posedge clk_i) begin
    decode_word_q <= pattern_t'(word_data);
    decode_used_q <= word_used_q && !word_dbe;
    decode_sbe_q  <= word_used_q && word_sbe;
    decode_dbe_q  <= word_used_q && word_dbe;
  end

  assign decode_sbe_o = decode_sbe_q;
  assign decode_dbe_o = decode_dbe_q;

  // Lookup
  // A don't-care layer reads the pair bit above the 256 single superstrips.
  logic [NUM_LAYERS-1:0] hits;
  logic [LayerCountW-1:0] hit_count;
  logic enough;

  always_comb begin
    logic [$clog2(WIDE_W)-1:0] index;
    hit_count = '0;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      if (decode_word_q.dc[l]) begin
        index = $clog2(WIDE_W)'(NUM_SS) + $clog2(WIDE_W)
            '({decode_word_q.ss[l][SS_W-1:Z_BIN_W+1], decode_word_q.ss[l][Z_BIN_W-1:0]});
      end else begin
        index = $clog2(WIDE_W)'(decode_word_q.ss[l]);
      end
      hits[l]   = map_i[l][index];
      hit_count = hit_count + LayerCountW'(hits[l]);
    end
    enough = hit_count >= LayerCountW'(decode_six_i ? MATCH_MIN_HIGH : MATCH_MIN_LOW);
  end

  logic look_match_q;
  logic [NUM_LAYERS-1:0] look_hits_q;
  pattern_t look_word_q;

  always_ff @(posedge clk_i) begin
    look_match_q <= decode_used_q && enough;
    look_hits_q  <= hits;
    look_word_q  <= decode_word_q;
  end

  assign look_match_o = look_match_q;
  assign look_hits_o  = look_hits_q;
  assign look_word_o  = look_word_q;

endmodule
