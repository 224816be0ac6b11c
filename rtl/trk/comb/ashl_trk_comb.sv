// Combination builder. We compare every road's superstrips with the stub lists
// of its crossing in one wide stage, take the first two candidates of each road
// and layer, and lay the kept combinations of all roads out over the fit slots
// with a prefix sum. The slots are filled with the stubs' phi and z straight
// from the list read port in the last stage.
module ashl_trk_comb
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    ashl_trk_road_if.snk roads,
    ashl_trk_hits_if.comb lists,
    ashl_trk_slot_if.src slots
);

  localparam int unsigned KeepW = $clog2(COMBS_PER_ROAD + 1);
  localparam int unsigned OffsetW = $clog2(NUM_ROADS * COMBS_PER_ROAD + 1);
  localparam int unsigned LayerCountW = $clog2(NUM_LAYERS + 1);
  // The don't-care bit widens a superstrip to both values of this bit
  localparam int unsigned PairBit = Z_BIN_W;

  // Road fields that go into every slot of the road
  typedef struct packed {
    logic [PATTERN_IDX_W-1:0] pattern;
    logic [SET_W-1:0]         set;
    logic [NUM_LAYERS-1:0]    hits;
  } road_tag_t;

  // Road fields with the stubs each combination takes
  typedef struct packed {
    logic [PATTERN_IDX_W-1:0]              pattern;
    logic [SET_W-1:0]                      set;
    logic [VARIANT_W-1:0]                  variant;
    logic [NUM_LAYERS-1:0]                 hits;
    logic [NUM_LAYERS-1:0]                 used;
    logic [NUM_LAYERS-1:0]                 flip_low;
    logic [NUM_LAYERS-1:0]                 flip_high;
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0] first;
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0] second;
  } road_plan_t;

  // Lowest set bit of a candidate map, by a log-depth prefix OR
  function automatic logic [LIST_DEPTH-1:0] lowest_entry(logic [LIST_DEPTH-1:0] map);
    logic [LIST_DEPTH-1:0] below;
    below = map << 1;
    for (int unsigned step = 1; step < LIST_DEPTH; step *= 2) begin
      below = below | (below << step);
    end
    return map & ~below;
  endfunction

  function automatic logic [STUB_IDX_W-1:0] entry_index(logic [LIST_DEPTH-1:0] onehot);
    logic [STUB_IDX_W-1:0] index;
    logic [LIST_DEPTH-1:0] mask;
    for (int unsigned b = 0; b < STUB_IDX_W; b++) begin
      for (int unsigned e = 0; e < LIST_DEPTH; e++) begin
        mask[e] = e[b];
      end
      index[b] = |(onehot & mask);
    end
    return index;
  endfunction

  function automatic logic [NUM_LAYERS-1:0] lowest_layer(logic [NUM_LAYERS-1:0] mask);
    logic [NUM_LAYERS-1:0] lowest;
    logic                  seen;
    seen = 1'b0;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      lowest[l] = mask[l] && !seen;
      seen = seen || mask[l];
    end
    return lowest;
  endfunction

  // Stage valids
  logic capture_valid_q;
  logic match_valid_q;
  logic pick_valid_q;
  logic offset_valid_q;
  logic slot_valid_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      capture_valid_q <= 1'b0;
      match_valid_q   <= 1'b0;
      pick_valid_q    <= 1'b0;
      offset_valid_q  <= 1'b0;
      slot_valid_q    <= 1'b0;
    end else begin
      capture_valid_q <= roads.valid;
      match_valid_q   <= capture_valid_q;
      pick_valid_q    <= match_valid_q;
      offset_valid_q  <= pick_valid_q;
      slot_valid_q    <= offset_valid_q;
    end
  end

  // Road capture
  // The matcher overwrites its list in the next cycle, so we take it on the strobe.
  trk_ctx_t capture_ctx_q;
  road_t [NUM_ROADS-1:0] capture_road_q;

  always_ff @(posedge clk_i) begin
    if (roads.valid) begin
      capture_ctx_q  <= roads.ctx;
      capture_road_q <= roads.road;
    end
  end

  // List read port
  // The port stays on the crossing's copy from the compare to the slot fill. The
  // next crossing's roads come a whole slot later, so the copy never changes
  // under a read.
  logic read_valid_q;
  logic [COPY_W-1:0] read_copy_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      read_valid_q <= 1'b0;
      read_copy_q  <= '0;
    end else begin
      read_valid_q <= roads.valid || capture_valid_q || match_valid_q || pick_valid_q;
      if (roads.valid) begin
        read_copy_q <= roads.ctx.copy;
      end
    end
  end

  assign lists.rd_valid = read_valid_q;
  assign lists.rd_copy  = read_copy_q;

  // Superstrip compare
  logic [NUM_ROADS-1:0][NUM_LAYERS-1:0][LIST_DEPTH-1:0] candidate;

  for (genvar r = 0; r < NUM_ROADS; r++) begin : g_compare_road
    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_compare_layer
      logic [SS_W-1:0] pair_mask;

      assign pair_mask = SS_W'(capture_road_q[r].word.dc[l]) << PairBit;

      for (genvar e = 0; e < LIST_DEPTH; e++) begin : g_entry
        assign candidate[r][l][e] = capture_road_q[r].valid &&
            LIST_COUNT_W'(e) < lists.rd_count[l] &&
            ((lists.rd_entry[l][e].ss ^ capture_road_q[r].word.ss[l]) & ~pair_mask) == '0;
      end
    end
  end

  trk_ctx_t match_ctx_q;
  road_tag_t [NUM_ROADS-1:0] match_tag_q;
  logic [NUM_ROADS-1:0][NUM_LAYERS-1:0][LIST_DEPTH-1:0] match_map_q;

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      match_ctx_q <= capture_ctx_q;
      match_map_q <= candidate;
      for (int unsigned r = 0; r < NUM_ROADS; r++) begin
        match_tag_q[r].pattern <= capture_road_q[r].pattern;
        match_tag_q[r].set     <= capture_road_q[r].word.set;
        match_tag_q[r].hits    <= capture_road_q[r].hits;
      end
    end
  end

  // First two candidates
  road_plan_t [NUM_ROADS-1:0] plan;
  logic [NUM_ROADS-1:0][KeepW-1:0] keep;
  logic [NUM_ROADS-1:0] road_stubs_trunc;
  logic [NUM_ROADS-1:0] road_combs_trunc;

  for (genvar r = 0; r < NUM_ROADS; r++) begin : g_pick_road
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0] first;
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0] second;
    logic [NUM_LAYERS-1:0] used;
    logic [NUM_LAYERS-1:0] double;
    logic [NUM_LAYERS-1:0] more;

    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_pick_layer
      logic [LIST_DEPTH-1:0] first_onehot;
      logic [LIST_DEPTH-1:0] rest;
      logic [LIST_DEPTH-1:0] second_onehot;

      assign first_onehot = lowest_entry(match_map_q[r][l]);
      assign rest = match_map_q[r][l] & ~first_onehot;
      assign second_onehot = lowest_entry(rest);
      assign first[l] = entry_index(first_onehot);
      assign second[l] = entry_index(second_onehot);
      assign used[l] = |match_map_q[r][l];
      assign double[l] = |rest;
      assign more[l] = |(rest & ~second_onehot);
    end

    // Combination count and variant
    logic [LayerCountW-1:0] double_count;
    logic [LayerCountW-1:0] empty_count;

    always_comb begin
      double_count = '0;
      empty_count  = '0;
      for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
        double_count = double_count + LayerCountW'(double[l]);
        empty_count  = empty_count + LayerCountW'(!used[l]);
      end

      plan[r].variant = '0;
      for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
        if (!used[l]) begin
          plan[r].variant = VARIANT_W'(l + 1);
        end
      end

      if (empty_count > LayerCountW'(1)) begin
        keep[r] = '0;
      end else if (double_count == '0) begin
        keep[r] = KeepW'(1);
      end else if (double_count == LayerCountW'(1)) begin
        keep[r] = KeepW'(2);
      end else begin
        keep[r] = KeepW'(COMBS_PER_ROAD);
      end
      road_combs_trunc[r] = empty_count <= LayerCountW'(1) && double_count > LayerCountW'(2);
      road_stubs_trunc[r] = |more;

      // Layers whose second stub goes with combination bits 0 and 1
      plan[r].flip_low = lowest_layer(double);
      plan[r].flip_high = lowest_layer(double & ~plan[r].flip_low);

      plan[r].first = first;
      plan[r].second = second;
      plan[r].used = used;
      plan[r].pattern = match_tag_q[r].pattern;
      plan[r].set = match_tag_q[r].set;
      plan[r].hits = match_tag_q[r].hits;
    end
  end

  trk_ctx_t pick_ctx_q;
  road_plan_t [NUM_ROADS-1:0] pick_plan_q;
  logic [NUM_ROADS-1:0][KeepW-1:0] pick_keep_q;
  logic pick_stubs_trunc_q;
  logic pick_combs_trunc_q;

  always_ff @(posedge clk_i) begin
    if (match_valid_q) begin
      pick_ctx_q         <= match_ctx_q;
      pick_plan_q        <= plan;
      pick_keep_q        <= keep;
      pick_stubs_trunc_q <= |road_stubs_trunc;
      pick_combs_trunc_q <= |road_combs_trunc;
    end
  end

  // Slot offsets
  // An in-place prefix sum, stepping down so that every road still reads the
  // sum of the previous step.
  logic [NUM_ROADS-1:0][OffsetW-1:0] prefix;

  always_comb begin
    for (int unsigned r = 0; r < NUM_ROADS; r++) begin
      prefix[r] = OffsetW'(pick_keep_q[r]);
    end
    for (int unsigned step = 1; step < NUM_ROADS; step *= 2) begin
      for (int r = NUM_ROADS - 1; r >= int'(step); r--) begin
        prefix[r] = prefix[r] + prefix[r-step];
      end
    end
  end

  trk_ctx_t offset_ctx_q;
  road_plan_t [NUM_ROADS-1:0] offset_plan_q;
  logic [NUM_ROADS-1:0][OffsetW-1:0] offset_end_q;
  logic offset_stubs_trunc_q;
  logic offset_combs_trunc_q;

  always_ff @(posedge clk_i) begin
    if (pick_valid_q) begin
      offset_ctx_q         <= pick_ctx_q;
      offset_plan_q        <= pick_plan_q;
      offset_end_q         <= prefix;
      offset_stubs_trunc_q <= pick_stubs_trunc_q;
      offset_combs_trunc_q <= pick_combs_trunc_q;
    end
  end

  // Slot fill
  // Road r owns the slots from the end of road r - 1 up to its own end.
  logic [NUM_ROADS-1:0][OffsetW-1:0] offset_start;
  slot_t [NUM_SLOTS-1:0] fill;

  always_comb begin
    offset_start[0] = '0;
    for (int unsigned r = 1; r < NUM_ROADS; r++) begin
      offset_start[r] = offset_end_q[r-1];
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic owned;
    logic [ROAD_IDX_W-1:0] owner;
    logic [COMB_IDX_W-1:0] comb;
    logic [NUM_LAYERS-1:0] flip;
    road_plan_t owner_plan;

    always_comb begin
      logic [COMB_IDX_W-1:0] distance;
      owned = 1'b0;
      owner = '0;
      owner_plan = '0;
      comb = '0;
      for (int unsigned r = 0; r < NUM_ROADS; r++) begin
        distance = COMB_IDX_W'(s) - offset_start[r][COMB_IDX_W-1:0];
        if (offset_start[r] <= OffsetW'(s) && OffsetW'(s) < offset_end_q[r]) begin
          owned = 1'b1;
          owner = owner | ROAD_IDX_W'(r);
          comb = comb | distance;
          owner_plan = owner_plan | offset_plan_q[r];
        end
      end
    end

    assign fill[s].valid = owned;
    assign fill[s].road = owner;
    assign fill[s].comb = comb;
    assign fill[s].set = owner_plan.set;
    assign fill[s].variant = owner_plan.variant;
    assign fill[s].pattern = owner_plan.pattern;
    assign fill[s].hits = owner_plan.hits;
    assign fill[s].stub_valid = owner_plan.used;
    assign flip = (comb[0] ? owner_plan.flip_low : '0) | (comb[1] ? owner_plan.flip_high : '0);

    // Stub read
    for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
      logic [STUB_IDX_W-1:0] stub;

      assign stub = flip[l] ? owner_plan.second[l] : owner_plan.first[l];
      assign fill[s].stub[l] = owner_plan.used[l] ? stub : '0;
      assign fill[s].phi[l] = owner_plan.used[l] ? lists.rd_entry[l][stub].phi : '0;
      assign fill[s].z[l] = owner_plan.used[l] ? lists.rd_entry[l][stub].z : '0;
    end
  end

  // Truncation and slot count
  logic [OffsetW-1:0] total;
  trk_ctx_t fill_ctx;

  assign total = offset_end_q[NUM_ROADS-1];

  always_comb begin
    fill_ctx = offset_ctx_q;
    fill_ctx.trunc[TRUNC_STUBS] = offset_ctx_q.trunc[TRUNC_STUBS] || offset_stubs_trunc_q;
    fill_ctx.trunc[TRUNC_COMBS] = offset_ctx_q.trunc[TRUNC_COMBS] || offset_combs_trunc_q;
    fill_ctx.trunc[TRUNC_FITS] = offset_ctx_q.trunc[TRUNC_FITS] || total > OffsetW'(NUM_SLOTS);
    fill_ctx.flags[FLAG_TRUNC] = offset_ctx_q.flags[FLAG_TRUNC] || |fill_ctx.trunc;
    fill_ctx.counts.fits = total > OffsetW'(NUM_SLOTS) ? SLOT_COUNT_W'(NUM_SLOTS) :
        SLOT_COUNT_W'(total);
  end

  // Output register
  trk_ctx_t slot_ctx_q;
  slot_t [NUM_SLOTS-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    if (offset_valid_q) begin
      slot_ctx_q <= fill_ctx;
      slot_q     <= fill;
    end
  end

  assign slots.valid = slot_valid_q;
  assign slots.ctx   = slot_ctx_q;
  assign slots.slot  = slot_q;

endmodule
