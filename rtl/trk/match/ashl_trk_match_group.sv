// Lane group of the pattern matcher. The group keeps its own copy of the
// crossing's widened hit maps and runs LANES lanes through the 11 beats of a
// crossing from its own beat counter, started by the hit map strobe. After the
// lookup we pack the matching lanes of each beat to the low entries, in lane
// order, so the road list only has to place whole groups.
module ashl_trk_match_group
  import ashl_trk_pkg::*;
#(
    parameter int unsigned GROUP = 0,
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

  localparam int unsigned BeatW = ashl_pkg::WORD_IDX_W;
  localparam int unsigned LaneW = $clog2(LANES);
  localparam int unsigned MatchLaneW = $clog2(NUM_MATCH_LANES);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(MATCH_BEATS - 1);

  // Load requests of this group
  logic load_write_q;
  logic load_read_q;
  logic load_bank_q;
  logic [LaneW-1:0] load_lane_q;
  logic [BeatW-1:0] load_beat_q;
  logic [PATTERN_CW_W-1:0] load_word_q;
  logic [LANES-1:0][PATTERN_CW_W-1:0] read_word;
  logic load_ours;

  assign load_ours = (load_index_i[MatchLaneW-1:0] >> LaneW) == MatchLaneW'(GROUP);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_write_q <= 1'b0;
      load_read_q  <= 1'b0;
    end else begin
      load_write_q <= load_write_i && load_ours;
      load_read_q  <= load_read_i && load_ours;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_write_i || load_read_i) begin
      load_bank_q <= load_bank_i;
      load_lane_q <= LaneW'(load_index_i);
      load_beat_q <= BeatW'(load_index_i >> MatchLaneW);
      load_word_q <= load_word_i;
    end
  end

  // Read-back, zero unless this group was read
  logic [PATTERN_CW_W-1:0] back_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      back_q <= '0;
    end else begin
      back_q <= load_read_q ? read_word[load_lane_q] : '0;
    end
  end

  assign load_word_o = back_q;

  // Beat counter and per-stage controls
  logic fetch_valid_q;
  logic [BeatW-1:0] fetch_beat_q;
  logic fetch_bank_q;
  logic [PATTERN_IDX_W:0] fetch_count_q;
  logic fetch_six_q;
  logic word_valid_q;
  logic word_six_q;
  logic decode_valid_q;
  logic decode_six_q;
  logic look_valid_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      fetch_valid_q  <= 1'b0;
      fetch_beat_q   <= '0;
      word_valid_q   <= 1'b0;
      decode_valid_q <= 1'b0;
      look_valid_q   <= 1'b0;
    end else begin
      if (start_i) begin
        fetch_valid_q <= 1'b1;
        fetch_beat_q  <= '0;
      end else if (fetch_valid_q) begin
        fetch_valid_q <= fetch_beat_q != LastBeat;
        fetch_beat_q  <= fetch_beat_q + 1'b1;
      end
      word_valid_q   <= fetch_valid_q;
      decode_valid_q <= word_valid_q;
      look_valid_q   <= decode_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      fetch_bank_q  <= bank_i;
      fetch_count_q <= count_i;
      fetch_six_q   <= six_i;
    end
    word_six_q   <= fetch_six_q;
    decode_six_q <= word_six_q;
  end

  // Hit maps of the crossing
  logic [NUM_LAYERS-1:0][WIDE_W-1:0] map_q;

  always_ff @(posedge clk_i) begin
    map_q <= map_i;
  end

  // Lanes
  logic [LANES-1:0] decode_sbe;
  logic [LANES-1:0] decode_dbe;
  logic [LANES-1:0] look_match;
  logic [LANES-1:0][NUM_LAYERS-1:0] look_hits;
  pattern_t [LANES-1:0] look_word;

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    ashl_trk_match_lane #(
        .LANE(GROUP * LANES + j)
    ) u_lane (
        .clk_i        (clk_i),
        .write_i      (load_write_q && load_lane_q == LaneW'(j)),
        .write_bank_i (load_bank_q),
        .write_beat_i (load_beat_q),
        .write_word_i (load_word_q),
        .read_bank_i  (load_bank_q),
        .read_beat_i  (load_beat_q),
        .read_word_o  (read_word[j]),
        .fetch_bank_i (fetch_bank_q),
        .fetch_beat_i (fetch_beat_q),
        .fetch_count_i(fetch_count_q),
        .decode_six_i (decode_six_q),
        .map_i        (map_q),
        .decode_sbe_o (decode_sbe[j]),
        .decode_dbe_o (decode_dbe[j]),
        .look_match_o (look_match[j]),
        .look_hits_o  (look_hits[j]),
        .look_word_o  (look_word[j])
    );
  end

  // SECDED marks of the beat
  logic look_sbe_q;
  logic look_dbe_q;

  always_ff @(posedge clk_i) begin
    look_sbe_q <= decode_valid_q && |decode_sbe;
    look_dbe_q <= decode_valid_q && |decode_dbe;
  end

  assign look_match_o = look_valid_q ? look_match : '0;
  assign look_sbe_o   = look_sbe_q;
  assign look_dbe_o   = look_dbe_q;

  // Pack
  // Each matching lane moves down by the number of misses below it.
  typedef struct packed {
    logic [LaneW-1:0]      lane;
    pattern_t              word;
    logic [NUM_LAYERS-1:0] hits;
  } packed_lane_t;

  logic [LANES-1:0][LaneW-1:0] packing_shift;
  packed_lane_t [LANES-1:0] packing;
  logic [LANES-1:0] packed_valid;
  packed_lane_t [LANES-1:0] packed_lane;

  always_comb begin
    logic [LaneW-1:0] misses;
    misses = '0;
    for (int unsigned j = 0; j < LANES; j++) begin
      packing_shift[j] = misses;
      packing[j].lane = LaneW'(j);
      packing[j].word = look_word[j];
      packing[j].hits = look_hits[j];
      misses = misses + LaneW'(!look_match_o[j]);
    end
  end

  ashl_trk_match_compress #(
      .ENTRIES(LANES),
      .DATA_W ($bits(packed_lane_t))
  ) u_pack (
      .valid_i(look_match_o),
      .shift_i(packing_shift),
      .data_i (packing),
      .valid_o(packed_valid),
      .data_o (packed_lane)
  );

  logic [LANES-1:0] pack_valid_q;
  logic [LANES-1:0][LaneW-1:0] pack_lane_q;
  pattern_t [LANES-1:0] pack_word_q;
  logic [LANES-1:0][NUM_LAYERS-1:0] pack_hits_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < LANES; j++) begin
      pack_valid_q[j] <= packed_valid[j];
      pack_lane_q[j]  <= packed_lane[j].lane;
      pack_word_q[j]  <= packed_lane[j].word;
      pack_hits_q[j]  <= packed_lane[j].hits;
    end
  end

  assign pack_valid_o = pack_valid_q;
  assign pack_lane_o  = pack_lane_q;
  assign pack_word_o  = pack_word_q;
  assign pack_hits_o  = pack_hits_q;

endmodule
