// Track selector. Each road keeps its best usable fit while the results stream
// in, two per beat. After the last beat we compare every pair of road tracks
// once, remove the duplicates, rank the rest by |curv| and place the first
// eleven into the track slots by a one-hot select.
module ashl_trk_sel
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    ashl_trk_fit_if.snk fits,
    ashl_trk_items_if.unit items,
    ashl_trk_track_if.src tracks
);

  localparam int unsigned MagnitudeW = PARAM_W + 1;
  localparam int unsigned SharedW = $clog2(NUM_LAYERS + 1);
  localparam int unsigned RankW = $clog2(NUM_ROADS);
  localparam int unsigned RoadCountW = $clog2(NUM_ROADS + 1);
  localparam int unsigned Pairs = NUM_ROADS * (NUM_ROADS - 1) / 2;

  // Fit of one road with what the duplicate check and the ranking need
  typedef struct packed {
    track_t                                track;
    logic [MagnitudeW-1:0]                 magnitude;
    logic [NUM_LAYERS-1:0]                 stub_valid;
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0] stub;
  } road_track_t;

  // Flat index of the pair a < b
  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    return a * NUM_ROADS - a * (a + 1) / 2 + (b - a - 1);
  endfunction

  // Usable fits
  logic [NUM_SETS-1:0][CHI2_W-1:0] beat_cut;
  logic [NUM_FITTERS-1:0] usable;
  logic same_road;
  logic [NUM_FITTERS-1:0][ROAD_IDX_W-1:0] arrival_road;
  road_track_t [NUM_FITTERS-1:0] arrival;

  assign beat_cut = items.scalars[fits.ctx.bank].chi2_cut;

  for (genvar f = 0; f < NUM_FITTERS; f++) begin : g_arrival
    fit_t result;
    logic signed [MagnitudeW-1:0] wide_curv;

    assign result = fits.result[f];
    assign usable[f] = result.valid && !result.dbe && result.chi2 <= beat_cut[result.set];
    assign wide_curv = MagnitudeW'(result.curv);

    assign arrival_road[f] = result.road;
    assign arrival[f].track.valid = 1'b1;
    assign arrival[f].track.curv = result.curv;
    assign arrival[f].track.phi0 = result.phi0;
    assign arrival[f].track.cot = result.cot;
    assign arrival[f].track.z0 = result.z0;
    assign arrival[f].track.chi2 = result.chi2;
    assign arrival[f].track.hits = result.hits;
    assign arrival[f].track.pattern = result.pattern;
    assign arrival[f].magnitude = wide_curv < 0 ? -wide_curv : wide_curv;
    assign arrival[f].stub_valid = result.stub_valid;
    assign arrival[f].stub = result.stub;

    // The arrival order already gives the combination order
    logic unused_comb;
    assign unused_comb = ^result.comb;
  end

  // Two results of one road in a beat are settled here, so that the road table
  // takes at most one of them. The first result holds the lower combination and
  // wins a tie.
  logic [NUM_FITTERS-1:0] keep;

  assign same_road = arrival_road[0] == arrival_road[1];
  assign keep[0] = usable[0] &&
      !(usable[1] && same_road && fits.result[1].chi2 < fits.result[0].chi2);
  assign keep[1] = usable[1] &&
      !(usable[0] && same_road && fits.result[0].chi2 <= fits.result[1].chi2);

  logic entry_valid_q;
  logic entry_first_q;
  logic entry_last_q;
  logic [NUM_FITTERS-1:0] entry_keep_q;
  logic [NUM_FITTERS-1:0][ROAD_IDX_W-1:0] entry_road_q;
  road_track_t [NUM_FITTERS-1:0] entry_track_q;
  trk_ctx_t entry_ctx_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= fits.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fits.valid) begin
      entry_first_q <= fits.sof;
      entry_last_q  <= fits.eof;
      entry_keep_q  <= keep;
      entry_road_q  <= arrival_road;
      entry_track_q <= arrival;
    end
    if (fits.valid && fits.eof) begin
      entry_ctx_q <= fits.ctx;
    end
  end

  // Road table
  // The first beat of a crossing starts every road empty.
  logic [NUM_ROADS-1:0] best_valid_q;
  road_track_t [NUM_ROADS-1:0] best_q;

  for (genvar q = 0; q < NUM_ROADS; q++) begin : g_road
    logic [NUM_FITTERS-1:0] hit;
    road_track_t candidate;
    logic held;
    logic better;

    for (genvar f = 0; f < NUM_FITTERS; f++) begin : g_hit
      assign hit[f] = entry_keep_q[f] && entry_road_q[f] == ROAD_IDX_W'(q);
    end

    assign candidate = hit[0] ? entry_track_q[0] : entry_track_q[1];
    assign held = !entry_first_q && best_valid_q[q];
    assign better = |hit && (!held || candidate.track.chi2 < best_q[q].track.chi2);

    always_ff @(posedge clk_i) begin
      if (!dp_rst_ni) begin
        best_valid_q[q] <= 1'b0;
      end else if (entry_valid_q) begin
        best_valid_q[q] <= held || |hit;
      end
    end

    always_ff @(posedge clk_i) begin
      if (entry_valid_q && better) begin
        best_q[q] <= candidate;
      end
    end
  end

  logic table_valid_q;
  trk_ctx_t table_ctx_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      table_valid_q <= 1'b0;
    end else begin
      table_valid_q <= entry_valid_q && entry_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_q && entry_last_q) begin
      table_ctx_q <= entry_ctx_q;
    end
  end

  // Pair compare
  // The table holds the crossing for this one cycle, because the next crossing's
  // first beat lands in it at the end of the cycle. We take a snapshot here, and
  // the later stages read the snapshot and the pair bits, which stay put until
  // the next crossing is a whole slot later.
  logic [2:0] dup_min;
  logic duplicates_on;
  logic [Pairs-1:0] close;
  logic [Pairs-1:0] lower;
  logic [Pairs-1:0] ahead;

  assign dup_min = items.scalars[table_ctx_q.bank].dup_min;
  assign duplicates_on = int'(dup_min) >= DUP_MIN_LOW && int'(dup_min) <= DUP_MIN_HIGH;

  for (genvar a = 0; a < NUM_ROADS; a++) begin : g_row
    for (genvar b = a + 1; b < NUM_ROADS; b++) begin : g_col
      logic [SharedW-1:0] shared;

      always_comb begin
        shared = '0;
        for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
          shared = shared + SharedW'(best_q[a].stub_valid[l] && best_q[b].stub_valid[l] &&
                                     best_q[a].stub[l] == best_q[b].stub[l]);
        end
      end

      assign close[pair_index(a, b)] = duplicates_on && shared >= SharedW'(dup_min);
      assign lower[pair_index(a, b)] = best_q[a].track.chi2 <= best_q[b].track.chi2;
      assign ahead[pair_index(a, b)] = best_q[a].magnitude <= best_q[b].magnitude;
    end
  end

  logic pair_valid_q;
  trk_ctx_t pair_ctx_q;
  logic [NUM_ROADS-1:0] track_valid_q;
  road_track_t [NUM_ROADS-1:0] track_q;
  logic [Pairs-1:0] close_q;
  logic [Pairs-1:0] lower_q;
  logic [Pairs-1:0] ahead_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= table_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_valid_q) begin
      pair_ctx_q <= table_ctx_q;
      pair_ctx_q.sbe <= table_ctx_q.sbe || items.err[table_ctx_q.bank].sel_sbe;
      pair_ctx_q.flags[FLAG_ECC] <= table_ctx_q.flags[FLAG_ECC] ||
          items.err[table_ctx_q.bank].sel_dbe;
      track_valid_q <= best_valid_q;
      track_q <= best_q;
      close_q <= close;
      lower_q <= lower;
      ahead_q <= ahead;
    end
  end

  // Duplicate removal
  // Track b removes track a when they are close and b has the lower chi-square,
  // the lower road winning a tie, whether or not b is removed itself.
  logic [NUM_ROADS-1:0] removed;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ROADS; a++) begin
      removed[a] = 1'b0;
      for (int unsigned b = 0; b < a; b++) begin
        removed[a] = removed[a] ||
            (track_valid_q[b] && close_q[pair_index(b, a)] && lower_q[pair_index(b, a)]);
      end
      for (int unsigned b = a + 1; b < NUM_ROADS; b++) begin
        removed[a] = removed[a] ||
            (track_valid_q[b] && close_q[pair_index(a, b)] && !lower_q[pair_index(a, b)]);
      end
    end
  end

  logic survivor_valid_q;
  trk_ctx_t survivor_ctx_q;
  logic [NUM_ROADS-1:0] survivor_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      survivor_valid_q <= 1'b0;
    end else begin
      survivor_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      survivor_ctx_q <= pair_ctx_q;
      survivor_q <= track_valid_q & ~removed;
    end
  end

  // Rank count
  logic [NUM_ROADS-1:0][RankW-1:0] rank;
  logic [RoadCountW-1:0] survivors;
  logic overflow;

  always_comb begin
    for (int unsigned a = 0; a < NUM_ROADS; a++) begin
      rank[a] = '0;
      for (int unsigned b = 0; b < a; b++) begin
        rank[a] = rank[a] + RankW'(survivor_q[b] && ahead_q[pair_index(b, a)]);
      end
      for (int unsigned b = a + 1; b < NUM_ROADS; b++) begin
        rank[a] = rank[a] + RankW'(survivor_q[b] && !ahead_q[pair_index(a, b)]);
      end
    end
  end

  always_comb begin
    survivors = '0;
    for (int unsigned a = 0; a < NUM_ROADS; a++) begin
      survivors = survivors + RoadCountW'(survivor_q[a]);
    end
  end

  assign overflow = survivors > RoadCountW'(NUM_TRACKS);

  logic rank_valid_q;
  trk_ctx_t rank_ctx_q;
  logic [TRACK_COUNT_W-1:0] rank_count_q;
  logic [NUM_ROADS-1:0] rank_placed_q;
  logic [NUM_ROADS-1:0][RankW-1:0] rank_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= survivor_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (survivor_valid_q) begin
      rank_ctx_q <= survivor_ctx_q;
      rank_ctx_q.trunc[TRUNC_TRACKS] <= survivor_ctx_q.trunc[TRUNC_TRACKS] || overflow;
      rank_ctx_q.flags[FLAG_TRUNC] <= survivor_ctx_q.flags[FLAG_TRUNC] ||
          |survivor_ctx_q.trunc || overflow;
      rank_count_q <= overflow ? TRACK_COUNT_W'(NUM_TRACKS) : TRACK_COUNT_W'(survivors);
      rank_placed_q <= survivor_q;
      rank_q <= rank;
    end
  end

  // One-hot placement
  track_t [NUM_TRACKS-1:0] placed;

  always_comb begin
    placed = '0;
    for (int unsigned j = 0; j < NUM_TRACKS; j++) begin
      for (int unsigned a = 0; a < NUM_ROADS; a++) begin
        if (rank_placed_q[a] && rank_q[a] == RankW'(j)) begin
          placed[j] = placed[j] | track_q[a].track;
        end
      end
    end
  end

  // Output register
  logic out_valid_q;
  trk_ctx_t out_ctx_q;
  logic [TRACK_COUNT_W-1:0] out_count_q;
  track_t [NUM_TRACKS-1:0] out_track_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= rank_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_valid_q) begin
      out_ctx_q   <= rank_ctx_q;
      out_count_q <= rank_count_q;
      out_track_q <= placed;
    end
  end

  assign tracks.valid = out_valid_q;
  assign tracks.ctx   = out_ctx_q;
  assign tracks.count = out_count_q;
  assign tracks.track = out_track_q;

endmodule
