// Unit testbench of the pattern matcher and its road list, driven from vectors of the reference model
module tb_match;
  import ashl_trk_pkg::*;

  localparam string UNIT = "trk_match";
  localparam string FOLDER = "build/trk_unit_match";
  localparam bit JUNK_INPUTS = 1'b0;

  typedef struct {
    longint unsigned due;
    int number;
    trk_ctx_t ctx;
    int unsigned count;
    road_t [NUM_ROADS-1:0] road;
  } expect_t;

  `include "tb_trk_unit.svh"

  ashl_trk_hits_if hits ();
  ashl_trk_items_if items ();
  ashl_trk_load_if load ();
  ashl_trk_road_if roads ();

  ashl_trk_match u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dp_rst_ni(dp_rst_n),
      .hits     (hits),
      .items    (items),
      .load     (load),
      .roads    (roads)
  );

  logic [LOAD_DATA_W-1:0] read_data;
  logic [LOAD_CHECK_W-1:0] read_check;

  assign read_data  = load.rdata_match;
  assign read_check = load.rcheck_match;

  `include "tb_trk_unit_load.svh"
  `include "tb_trk_unit_score.svh"

  task automatic quiet();
    quiet_load();
    hits.valid = 1'b0;
  endtask

  function automatic string road_text(road_t road);
    return $sformatf("valid %0d pattern %0d set %0d dc %02x ss %012x hits %02x", road.valid,
                     road.pattern, road.word.set, road.word.dc, road.word.ss, road.hits);
  endfunction

  task automatic compare_result(expect_t e);
    string what;
    what = "";
    if (roads.ctx != e.ctx) what = {"ctx ", ctx_text(roads.ctx), ", expected ", ctx_text(e.ctx)};
    for (int i = 0; i < NUM_ROADS && what == ""; i++) begin
      if (i < e.count ? roads.road[i] != e.road[i] : roads.road[i].valid) begin
        what = $sformatf("road %0d %s, expected %s", i, road_text(roads.road[i]),
                         i < e.count ? road_text(e.road[i]) : "valid 0");
      end
    end
    check(what == "", $sformatf("crossing %0d: %s", e.number, what));
  endtask

  // Road list scoreboard
  always @(negedge clk) begin
    if (started) score_result(roads.valid, roads.ctx.xid, "road list");
  end

  // Scalars of a bank, the fields the matcher does not read left as junk
  task automatic do_scalars();
    int unsigned bank;
    int unsigned count;
    int unsigned match_min;
    int unsigned sbe;
    int unsigned dbe;
    int unsigned others;
    trk_scalars_t scalars;
    void'($fscanf(fd, "%h %h %h %h %h %h", bank, count, match_min, sbe, dbe, others));
    wait_bank(bank, 1'b0);
    scalars = trk_scalars_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom, $urandom, $urandom, $urandom});
    scalars.pattern_count = (PATTERN_IDX_W + 1)'(count);
    scalars.match_min = 3'(match_min);
    items.scalars[bank] = scalars;
    items.err[bank] = '{stub_sbe: others[0], stub_dbe: others[1], match_sbe: sbe[0],
                        match_dbe: dbe[0], sel_sbe: others[2], sel_dbe: others[3],
                        out_sbe: others[4], out_dbe: others[5]};
    ready_at[bank] = cycle + 64'(LOAD_WR_LAT + 1);
  endtask

  // Hit maps stay frozen until the next strobe, as the stub former holds them
  task automatic do_crossing();
    expect_t e;
    int unsigned bank;
    trk_ctx_t ctx;
    logic [NUM_SS-1:0] map[NUM_LAYERS];
    int unsigned pattern;
    int unsigned mask;
    logic [PATTERN_DATA_W-1:0] word;
    void'($fscanf(fd, "%h", bank));
    read_ctx(ctx);
    for (int l = 0; l < NUM_LAYERS; l++) void'($fscanf(fd, "%h", map[l]));
    read_ctx(e.ctx);
    void'($fscanf(fd, "%h", e.count));
    e.road = '0;
    for (int i = 0; i < int'(e.count); i++) begin
      void'($fscanf(fd, "%h %h %h", pattern, word, mask));
      e.road[i].valid = 1'b1;
      e.road[i].pattern = PATTERN_IDX_W'(pattern);
      e.road[i].word = pattern_t'(word);
      e.road[i].hits = NUM_LAYERS'(mask);
    end
    wait_until(next_issue);
    wait_until(ready_at[bank]);
    hits.valid = 1'b1;
    hits.ctx = ctx;
    for (int l = 0; l < NUM_LAYERS; l++) hits.hits[l] = map[l];
    e.due = cycle + 64'(LAT_MATCH);
    queue_crossing(e);
    busy_until[bank] = e.due;
  endtask

  task automatic do_reset(bit hardware);
    int unsigned cycles;
    void'($fscanf(fd, "%d", cycles));
    drop_late_results();
    if (hardware) reads.delete();
    hold_reset(cycles, hardware);
  endtask

  task automatic run_command(string kind, output bit known);
    known = 1'b1;
    case (kind)
      "W": do_write();
      "R": do_read();
      "S": do_scalars();
      "X": do_crossing();
      "D": do_reset(1'b0);
      "H": do_reset(1'b1);
      default: known = 1'b0;
    endcase
  endtask

  initial begin
    open_vectors();
    quiet();
    hits.ctx = junk_ctx();
    hits.hits = '0;
    items.scalars = '0;
    items.err = '0;

    run_vectors();

    drain(LAT_MATCH + LOAD_RD_LAT + 4);
    check(pending.size() == 0, $sformatf("%0d road lists never came", pending.size()));
    check(reads.size() == 0, $sformatf("%0d reads never returned", reads.size()));
    finish_run();
  end

endmodule
