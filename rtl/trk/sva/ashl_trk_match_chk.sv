// Assertions of the pattern matcher, bound into every ashl_trk_match
module ashl_trk_match_chk
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic hits_valid_i,
    input logic [ashl_pkg::XID_W-1:0] hits_xid_i,
    input logic roads_valid_i,
    input trk_ctx_t roads_ctx_i,
    input road_t [NUM_ROADS-1:0] roads_road_i,
    input logic load_rd_valid_i,
    input logic [ashl_pkg::ITEM_ADDR_W-1:0] load_addr_i,
    input logic [LOAD_DATA_W-1:0] load_rdata_i,
    input logic [LOAD_CHECK_W-1:0] load_rcheck_i,
    input logic write_i,
    input logic write_bank_i,
    input logic fetch_i,
    input logic fetch_bank_i
);

  localparam int unsigned Spacing = ashl_pkg::SLOT_CYCLES - 1;

  // Valid roads first, in bank order, the rest all zero
  function automatic logic roads_ordered(road_t [NUM_ROADS-1:0] road,
                                         logic [ROAD_COUNT_W-1:0] count);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned r = 0; r < NUM_ROADS; r++) begin
      if (road[r].valid != (r < count)) ordered = 1'b0;
      if (!road[r].valid && road[r] != '0) ordered = 1'b0;
      if (r > 0 && road[r].valid && road[r].pattern <= road[r-1].pattern) ordered = 1'b0;
    end
    return ordered;
  endfunction

  function automatic logic roads_hit(road_t [NUM_ROADS-1:0] road);
    logic hit;
    hit = 1'b1;
    for (int unsigned r = 0; r < NUM_ROADS; r++) begin
      if (road[r].valid && $countones(road[r].hits) < MATCH_MIN_LOW) hit = 1'b0;
      if (road[r].valid && int'(road[r].pattern) >= NUM_PATTERNS) hit = 1'b0;
    end
    return hit;
  endfunction

  // Datapath run history
  logic [LAT_MATCH-1:0] run_q;
  logic [Spacing-1:0] hits_history_q;
  logic ran_all;

  always_ff @(posedge clk_i) begin
    run_q <= {run_q[LAT_MATCH-2:0], dp_rst_ni};
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      hits_history_q <= '0;
    end else begin
      hits_history_q <= {hits_history_q[Spacing-2:0], hits_valid_i};
    end
  end

  assign ran_all = &run_q;

  // Crossings in flight
  logic [LAT_MATCH-1:0] hits_delay_q;
  logic [LAT_MATCH-1:0][ashl_pkg::XID_W-1:0] xid_delay_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      hits_delay_q <= '0;
    end else begin
      hits_delay_q <= {hits_delay_q[LAT_MATCH-2:0], hits_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    xid_delay_q <= {xid_delay_q[LAT_MATCH-2:0], hits_xid_i};
  end

  // Crossing spacing and output timing
  a_hits_spaced :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) hits_valid_i |-> hits_history_q == '0);

  a_roads_after_hits :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      roads_valid_i |-> hits_delay_q[LAT_MATCH-1]);

  a_hits_give_roads :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      hits_delay_q[LAT_MATCH-1] && ran_all |-> roads_valid_i);

  a_crossing_kept :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      roads_valid_i |-> roads_ctx_i.xid == xid_delay_q[LAT_MATCH-1]);

  a_ctx_known :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) roads_valid_i |-> !$isunknown(
      roads_ctx_i
  ));

  // Road list
  a_roads_ordered :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) roads_valid_i |-> roads_ordered(
      roads_road_i, roads_ctx_i.counts.roads
  ));

  a_roads_hit :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) roads_valid_i |-> roads_hit(
      roads_road_i
  ));

  a_roads_trunc :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      roads_valid_i && roads_ctx_i.trunc[TRUNC_ROADS] |->
      int'(roads_ctx_i.counts.roads) == NUM_ROADS && roads_ctx_i.flags[FLAG_TRUNC]);

  a_roads_bound :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      roads_valid_i |-> int'(roads_ctx_i.counts.roads) <= NUM_ROADS);

  // Loads reach the bank that the pipeline is not reading. The groups write a
  // cycle after the request register.
  a_write_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) $past(
      write_i
  ) && fetch_i |-> $past(
      write_bank_i
  ) != fetch_bank_i);

  // Read-back timing
  a_read_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, LOAD_RD_LAT
  ) && !$past(
      load_rd_valid_i && int'(load_addr_i) < NUM_PATTERNS, LOAD_RD_LAT
  ) |-> load_rdata_i == '0 && load_rcheck_i == '0);

endmodule

bind ashl_trk_match ashl_trk_match_chk u_match_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dp_rst_ni      (dp_rst_ni),
    .hits_valid_i   (hits.valid),
    .hits_xid_i     (hits.ctx.xid),
    .roads_valid_i  (roads.valid),
    .roads_ctx_i    (roads.ctx),
    .roads_road_i   (roads.road),
    .load_rd_valid_i(load.request.rd_valid),
    .load_addr_i    (load.request.addr),
    .load_rdata_i   (load.rdata_match),
    .load_rcheck_i  (load.rcheck_match),
    .write_i        (request_write_q),
    .write_bank_i   (request_bank_q),
    .fetch_i        (seq_valid_q),
    .fetch_bank_i   (ctx_q.bank)
);
