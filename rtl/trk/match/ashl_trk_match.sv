// Pattern matcher. We freeze the crossing's hit maps with the pair ORs of the
// don't-care lookup, fan them out over two register levels to 16 lane groups,
// and let each group run its 8 lanes over the 11 beats of the pattern bank. The
// road list collects the first 16 matches in bank order. Loads and read-back
// reach the pattern words of the shadow bank through the same groups.
module ashl_trk_match
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_trk_hits_if.match hits,
    ashl_trk_items_if.unit items,
    ashl_trk_load_if.match load,
    ashl_trk_road_if.src roads
);

  localparam int unsigned GroupLanes = 8;
  localparam int unsigned NumGroups = NUM_MATCH_LANES / GroupLanes;
  localparam int unsigned FanCopies = 4;
  localparam int unsigned GroupsPerCopy = NumGroups / FanCopies;
  localparam int unsigned GroupLaneW = $clog2(GroupLanes);
  localparam int unsigned BeatW = ashl_pkg::WORD_IDX_W;
  localparam int unsigned PairW = $clog2(NUM_PAIRS);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(MATCH_BEATS - 1);
  localparam int unsigned LookDelay = 3;

  // Crossing items
  logic [PATTERN_IDX_W:0] pattern_count;
  logic six;

  assign pattern_count = items.scalars[hits.ctx.bank].pattern_count;
  assign six = items.scalars[hits.ctx.bank].match_min[2:1] == 2'b11;

  trk_ctx_t ctx_q;

  always_ff @(posedge clk_i) begin
    if (hits.valid) begin
      ctx_q <= hits.ctx;
      ctx_q.sbe <= hits.ctx.sbe || items.err[hits.ctx.bank].match_sbe;
      ctx_q.flags[FLAG_ECC] <= hits.ctx.flags[FLAG_ECC] || items.err[hits.ctx.bank].match_dbe;
    end
  end

  // Frozen maps with pair ORs
  // Pair k covers superstrips s and s ^ 4, the two azimuth bins of one pair at one z bin.
  logic [NUM_LAYERS-1:0][WIDE_W-1:0] wide;

  always_comb begin
    logic [SS_W-1:0] low;
    logic [SS_W-1:0] high;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      wide[l][NUM_SS-1:0] = hits.hits[l];
      for (int unsigned k = 0; k < NUM_PAIRS; k++) begin
        low = {(PairW - Z_BIN_W)'(k >> Z_BIN_W), 1'b0, Z_BIN_W'(k)};
        high = {(PairW - Z_BIN_W)'(k >> Z_BIN_W), 1'b1, Z_BIN_W'(k)};
        wide[l][NUM_SS+k] = hits.hits[l][low] || hits.hits[l][high];
      end
    end
  end

  logic [NUM_LAYERS-1:0][WIDE_W-1:0] frozen_q;
  logic [FanCopies-1:0][NUM_LAYERS-1:0][WIDE_W-1:0] fan_q;

  always_ff @(posedge clk_i) begin
    if (hits.valid) begin
      frozen_q <= wide;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < FanCopies; c++) begin
      fan_q[c] <= frozen_q;
    end
  end

  // Beat sequence of the road list, in step with the groups' lookup registers
  logic seq_valid_q;
  logic [BeatW-1:0] seq_beat_q;
  logic [LookDelay-1:0] delay_valid_q;
  logic [LookDelay-1:0][BeatW-1:0] delay_beat_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      seq_valid_q   <= 1'b0;
      seq_beat_q    <= '0;
      delay_valid_q <= '0;
    end else begin
      if (hits.valid) begin
        seq_valid_q <= 1'b1;
        seq_beat_q  <= '0;
      end else if (seq_valid_q) begin
        seq_valid_q <= seq_beat_q != LastBeat;
        seq_beat_q  <= seq_beat_q + 1'b1;
      end
      delay_valid_q <= {delay_valid_q[LookDelay-2:0], seq_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_beat_q <= {delay_beat_q[LookDelay-2:0], seq_beat_q};
  end

  // Load requests
  logic request_write_q;
  logic request_read_q;
  logic request_bank_q;
  logic [PATTERN_IDX_W-1:0] request_index_q;
  logic [PATTERN_CW_W-1:0] request_word_q;
  logic request_ours;

  assign request_ours = load.request.addr < ashl_pkg::ITEM_ADDR_W'(ITEM_PATTERN + NUM_PATTERNS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_write_q <= 1'b0;
      request_read_q  <= 1'b0;
    end else begin
      request_write_q <= load.request.wr_valid && request_ours;
      request_read_q  <= load.request.rd_valid && request_ours;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load.request.wr_valid || load.request.rd_valid) begin
      request_bank_q <= load.request.bank;
      request_index_q <= PATTERN_IDX_W'(load.request.addr - ITEM_PATTERN);
      request_word_q <= {
        load.request.wcheck[PATTERN_CHECK_W-1:0], load.request.wdata[PATTERN_DATA_W-1:0]
      };
    end
  end

  // Lane groups
  logic [NumGroups-1:0][PATTERN_CW_W-1:0] back_word;
  logic [NumGroups-1:0][GroupLanes-1:0] look_match;
  logic [NumGroups-1:0] look_sbe;
  logic [NumGroups-1:0] look_dbe;
  logic [NumGroups-1:0][GroupLanes-1:0] pack_valid;
  logic [NumGroups-1:0][GroupLanes-1:0][GroupLaneW-1:0] pack_lane;
  pattern_t [NumGroups-1:0][GroupLanes-1:0] pack_word;
  logic [NumGroups-1:0][GroupLanes-1:0][NUM_LAYERS-1:0] pack_hits;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    ashl_trk_match_group #(
        .GROUP(g),
        .LANES(GroupLanes)
    ) u_group (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .dp_rst_ni   (dp_rst_ni),
        .start_i     (hits.valid),
        .bank_i      (hits.ctx.bank),
        .count_i     (pattern_count),
        .six_i       (six),
        .map_i       (fan_q[g/GroupsPerCopy]),
        .load_write_i(request_write_q),
        .load_read_i (request_read_q),
        .load_bank_i (request_bank_q),
        .load_index_i(request_index_q),
        .load_word_i (request_word_q),
        .load_word_o (back_word[g]),
        .look_match_o(look_match[g]),
        .look_sbe_o  (look_sbe[g]),
        .look_dbe_o  (look_dbe[g]),
        .pack_valid_o(pack_valid[g]),
        .pack_lane_o (pack_lane[g]),
        .pack_word_o (pack_word[g]),
        .pack_hits_o (pack_hits[g])
    );
  end

  // Read-back
  // Groups that were not read answer zero, so an OR collects the word. Two more
  // registers bring it to the bus exactly LOAD_RD_LAT cycles after the request.
  logic [PATTERN_CW_W-1:0] back_any;
  logic [2:0][PATTERN_CW_W-1:0] back_q;

  always_comb begin
    back_any = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      back_any = back_any | back_word[g];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      back_q <= '0;
    end else begin
      back_q <= {back_q[1:0], back_any};
    end
  end

  assign load.rdata_match  = LOAD_DATA_W'(back_q[2][PATTERN_DATA_W-1:0]);
  assign load.rcheck_match = LOAD_CHECK_W'(back_q[2][PATTERN_CW_W-1:PATTERN_DATA_W]);

  // Road list
  ashl_trk_match_roads #(
      .GROUPS(NumGroups),
      .LANES (GroupLanes)
  ) u_roads (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_ni),
      .ctx_i       (ctx_q),
      .look_valid_i(delay_valid_q[LookDelay-1]),
      .look_beat_i (delay_beat_q[LookDelay-1]),
      .look_match_i(look_match),
      .look_sbe_i  (look_sbe),
      .look_dbe_i  (look_dbe),
      .pack_valid_i(pack_valid),
      .pack_lane_i (pack_lane),
      .pack_word_i (pack_word),
      .pack_hits_i (pack_hits),
      .roads       (roads)
  );

endmodule
