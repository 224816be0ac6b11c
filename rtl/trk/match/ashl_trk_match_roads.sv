// Road list of the pattern matcher. For each beat we count the misses below
// every group with a prefix sum, move the packed matches of all groups down by
// those counts in a log-depth compress network, and place the first 16 behind
// the roads of the earlier beats by the running count. The list of a crossing
// is complete and presented for one cycle after its last beat.
module ashl_trk_match_roads
  import ashl_trk_pkg::*;
#(
    parameter int unsigned GROUPS = 16,
    parameter int unsigned LANES  = 8
) (
    input logic clk_i,
    input logic dp_rst_ni,
    input trk_ctx_t ctx_i,
    input logic look_valid_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] look_beat_i,
    input logic [GROUPS-1:0][LANES-1:0] look_match_i,
    input logic [GROUPS-1:0] look_sbe_i,
    input logic [GROUPS-1:0] look_dbe_i,
    input logic [GROUPS-1:0][LANES-1:0] pack_valid_i,
    input logic [GROUPS-1:0][LANES-1:0][$clog2(LANES)-1:0] pack_lane_i,
    input pattern_t [GROUPS-1:0][LANES-1:0] pack_word_i,
    input logic [GROUPS-1:0][LANES-1:0][NUM_LAYERS-1:0] pack_hits_i,
    ashl_trk_road_if.src roads
);

  localparam int unsigned BeatW = ashl_pkg::WORD_IDX_W;
  localparam int unsigned Positions = GROUPS * LANES;
  localparam int unsigned PositionW = $clog2(Positions);
  localparam int unsigned CountW = $clog2(Positions + 1);
  localparam int unsigned GroupCountW = $clog2(LANES + 1);
  localparam int unsigned PrefixLevels = $clog2(GROUPS);
  localparam int unsigned SlideLevels = $clog2(NUM_ROADS) + 1;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(MATCH_BEATS - 1);

  // Stage valids
  logic count_valid_q;
  logic squeeze_valid_q;
  logic place_valid_q;
  logic place_last_q;
  logic out_valid_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      count_valid_q   <= 1'b0;
      squeeze_valid_q <= 1'b0;
      place_valid_q   <= 1'b0;
      out_valid_q     <= 1'b0;
    end else begin
      count_valid_q   <= look_valid_i;
      squeeze_valid_q <= count_valid_q;
      place_valid_q   <= squeeze_valid_q;
      out_valid_q     <= place_valid_q && place_last_q;
    end
  end

  // Misses below each group
  function automatic logic [GROUPS-1:0][CountW-1:0] prefix_level(logic [GROUPS-1:0][CountW-1:0] sum,
                                                                 int unsigned k);
    logic [GROUPS-1:0][CountW-1:0] wider;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      wider[g] = sum[g] + (g >= (1 << k) ? sum[g-(1<<k)] : '0);
    end
    return wider;
  endfunction

  logic [GROUPS-1:0][CountW-1:0] prefix;
  logic [GROUPS-1:0][PositionW-1:0] look_skip;
  logic [CountW-1:0] look_total;

  always_comb begin
    logic [GroupCountW-1:0] misses;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      misses = '0;
      for (int unsigned j = 0; j < LANES; j++) begin
        misses = misses + GroupCountW'(!look_match_i[g][j]);
      end
      prefix[g] = CountW'(misses);
    end
    for (int unsigned k = 0; k < PrefixLevels; k++) begin
      prefix = prefix_level(prefix, k);
    end

    for (int unsigned g = 0; g < GROUPS; g++) begin
      look_skip[g] = g == 0 ? '0 : PositionW'(prefix[g-1]);
    end
    look_total = CountW'(Positions) - prefix[GROUPS-1];
  end

  logic count_first_q;
  logic count_last_q;
  logic [BeatW-1:0] count_beat_q;
  logic count_sbe_q;
  logic count_dbe_q;
  logic [GROUPS-1:0][PositionW-1:0] count_skip_q;
  logic [CountW-1:0] count_total_q;

  always_ff @(posedge clk_i) begin
    if (look_valid_i) begin
      count_first_q <= look_beat_i == '0;
      count_last_q  <= look_beat_i == LastBeat;
      count_beat_q  <= look_beat_i;
      count_sbe_q   <= |look_sbe_i;
      count_dbe_q   <= |look_dbe_i;
      count_skip_q  <= look_skip;
      count_total_q <= look_total;
    end
  end

  // Compress
  // A match moves down by the misses below its group, and only the lowest
  // NUM_ROADS positions are kept at the end.
  typedef struct packed {
    logic [PositionW-1:0]  lane;
    pattern_t              word;
    logic [NUM_LAYERS-1:0] hits;
  } element_t;

  logic [Positions-1:0] squeeze_valid;
  logic [Positions-1:0][PositionW-1:0] squeeze_shift;
  element_t [Positions-1:0] squeeze;
  logic [Positions-1:0] squeezed_valid;
  element_t [Positions-1:0] squeezed;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned j = 0; j < LANES; j++) begin
        squeeze_valid[g*LANES+j] = pack_valid_i[g][j];
        squeeze_shift[g*LANES+j] = count_skip_q[g];
        squeeze[g*LANES+j].lane  = PositionW'(g * LANES) | PositionW'(pack_lane_i[g][j]);
        squeeze[g*LANES+j].word  = pack_word_i[g][j];
        squeeze[g*LANES+j].hits  = pack_hits_i[g][j];
      end
    end
  end

  ashl_trk_match_compress #(
      .ENTRIES(Positions),
      .DATA_W ($bits(element_t))
  ) u_compress (
      .valid_i(squeeze_valid),
      .shift_i(squeeze_shift),
      .data_i (squeeze),
      .valid_o(squeezed_valid),
      .data_o (squeezed)
  );

  // Running count of the crossing's matches
  logic [ROAD_COUNT_W-1:0] count_run;
  logic [CountW:0] count_sum;
  logic count_over;
  logic [ROAD_COUNT_W-1:0] count_fill;
  logic [ROAD_COUNT_W-1:0] run_q;

  assign count_run  = count_first_q ? '0 : run_q;
  assign count_sum  = (CountW + 1)'(count_run) + (CountW + 1)'(count_total_q);
  assign count_over = count_sum > (CountW + 1)'(NUM_ROADS);
  assign count_fill = count_over ? ROAD_COUNT_W'(NUM_ROADS) : ROAD_COUNT_W'(count_sum);

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      run_q <= '0;
    end else if (count_valid_q) begin
      run_q <= count_fill;
    end
  end

  logic squeeze_first_q;
  logic squeeze_last_q;
  logic [BeatW-1:0] squeeze_beat_q;
  logic squeeze_sbe_q;
  logic squeeze_dbe_q;
  logic [ROAD_COUNT_W-1:0] squeeze_run_q;
  logic [ROAD_COUNT_W-1:0] squeeze_fill_q;
  logic squeeze_over_q;
  logic [NUM_ROADS-1:0] squeeze_entry_valid_q;
  element_t [NUM_ROADS-1:0] squeeze_entry_q;

  always_ff @(posedge clk_i) begin
    if (count_valid_q) begin
      squeeze_first_q <= count_first_q;
      squeeze_last_q  <= count_last_q;
      squeeze_beat_q  <= count_beat_q;
      squeeze_sbe_q   <= count_sbe_q;
      squeeze_dbe_q   <= count_dbe_q;
      squeeze_run_q   <= count_run;
      squeeze_fill_q  <= count_fill;
      squeeze_over_q  <= count_over;
      for (int unsigned r = 0; r < NUM_ROADS; r++) begin
        squeeze_entry_valid_q[r] <= squeezed_valid[r];
        squeeze_entry_q[r]       <= squeezed[r];
      end
    end
  end

  // Place behind the earlier beats
  road_t [NUM_ROADS-1:0] slide;

  always_comb begin
    for (int unsigned r = 0; r < NUM_ROADS; r++) begin
      slide[r].valid = squeeze_entry_valid_q[r];
      slide[r].pattern = {squeeze_beat_q, squeeze_entry_q[r].lane};
      slide[r].word = squeeze_entry_q[r].word;
      slide[r].hits = squeeze_entry_q[r].hits;
      if (!squeeze_entry_valid_q[r]) slide[r] = '0;
    end
    for (int unsigned k = 0; k < SlideLevels; k++) begin
      if (squeeze_run_q[k]) slide = slide << ((1 << k) * $bits(road_t));
    end
  end

  logic place_first_q;
  logic place_sbe_q;
  logic place_dbe_q;
  logic place_over_q;
  logic [ROAD_COUNT_W-1:0] place_fill_q;
  road_t [NUM_ROADS-1:0] place_road_q;

  always_ff @(posedge clk_i) begin
    if (squeeze_valid_q) begin
      place_first_q <= squeeze_first_q;
      place_last_q  <= squeeze_last_q;
      place_sbe_q   <= squeeze_sbe_q;
      place_dbe_q   <= squeeze_dbe_q;
      place_over_q  <= squeeze_over_q;
      place_fill_q  <= squeeze_fill_q;
      place_road_q  <= slide;
    end
  end

  // Road list and context
  // Each beat fills only the entries above the earlier beats' roads, so an OR
  // merges them. The context comes from the matcher's capture register, which
  // holds until the next crossing's hit maps 11 cycles later, so we take it with
  // beat 0 here and rely on the fixed crossing spacing.
  road_t [NUM_ROADS-1:0] road_q;
  trk_ctx_t ctx_q;
  trk_ctx_t place_ctx;

  always_comb begin
    place_ctx = place_first_q ? ctx_i : ctx_q;
    place_ctx.sbe = place_ctx.sbe || place_sbe_q;
    place_ctx.flags[FLAG_ECC] = place_ctx.flags[FLAG_ECC] || place_dbe_q;
    place_ctx.trunc[TRUNC_ROADS] = place_ctx.trunc[TRUNC_ROADS] || place_over_q;
    place_ctx.flags[FLAG_TRUNC] = place_ctx.flags[FLAG_TRUNC] || place_over_q;
    place_ctx.counts.roads = place_fill_q;
  end

  always_ff @(posedge clk_i) begin
    if (place_valid_q) begin
      ctx_q <= place_ctx;
      for (int unsigned r = 0; r < NUM_ROADS; r++) begin
        road_q[r] <= place_first_q ? place_road_q[r] : road_q[r] | place_road_q[r];
      end
    end
  end

  assign roads.valid = out_valid_q;
  assign roads.ctx   = ctx_q;
  assign roads.road  = road_q;

endmodule
