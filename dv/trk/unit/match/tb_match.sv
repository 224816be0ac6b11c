// Unit testbench of the pattern matcher and its road list, driven from vectors of the reference model
module tb_match;
  import ashl_trk_pkg::*;

  localparam string UNIT = "trk_match";
  localparam string FOLDER = "build/trk_unit_match";

  typedef struct {
    longint unsigned due;
    int number;
    trk_ctx_t ctx;
    int unsigned count;
    road_t [NUM_ROADS-1:0] road;
  } expect_t;

  typedef struct {
    longint unsigned due;
    logic [LOAD_DATA_W-1:0] data;
    logic [LOAD_CHECK_W-1:0] check;
  } read_t;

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

  expect_t pending[$];
  read_t reads[$];
  longint unsigned busy_until[2] = '{0, 0};
  longint unsigned ready_at[2] = '{0, 0};
  longint unsigned next_issue = 0;
  int unsigned gap = ashl_pkg::SLOT_CYCLES;

  // Idle cycles carry junk on the load bus
  task automatic quiet();
    load.request.wr_valid = 1'b0;
    load.request.rd_valid = 1'b0;
    load.request.bank = 1'($urandom);
    load.request.addr = 16'($urandom);
    load.request.wdata = {6{$urandom}};
    load.request.wcheck = LOAD_CHECK_W'($urandom);
    hits.valid = 1'b0;
  endtask

  function automatic string road_text(road_t road);
    return $sformatf("valid %0d pattern %0d set %0d dc %02x ss %012x hits %02x", road.valid,
                     road.pattern, road.word.set, road.word.dc, road.word.ss, road.hits);
  endfunction

  task automatic compare_roads(expect_t e);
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
    if (started) begin
      while (pending.size() != 0 && pending[0].due < cycle) begin
        check(1'b0, $sformatf("crossing %0d: no road list in cycle %0d", pending[0].number,
                              pending[0].due));
        void'(pending.pop_front());
      end
      if (roads.valid) begin
        if (pending.size() != 0 && pending[0].due == cycle) begin
          compare_roads(pending.pop_front());
          progress = cycle;
        end else begin
          check(1'b0, $sformatf("road list of xid %03x with no crossing due", roads.ctx.xid));
        end
      end
    end
  end

  // Read-back checker
  always @(negedge clk) begin
    if (started && rst_n) begin
      if (reads.size() != 0 && reads[0].due == cycle) begin
        read_t r;
        r = reads.pop_front();
        check(load.rdata_match == r.data && load.rcheck_match == r.check,
              $sformatf("read-back %h %h, expected %h %h", load.rdata_match, load.rcheck_match,
                        r.data, r.check));
        progress = cycle;
      end else if (load.rdata_match != '0 || load.rcheck_match != '0) begin
        check(1'b0, $sformatf("read-back data %h %h with no read due", load.rdata_match,
                              load.rcheck_match));
      end
    end
  end

  task automatic wait_bank(int unsigned bank, bit loaded);
    while (cycle <= busy_until[bank] || (loaded && cycle < ready_at[bank])) begin
      @(negedge clk);
      quiet();
    end
  endtask

  task automatic do_write();
    int unsigned bank;
    logic [ashl_pkg::ITEM_ADDR_W-1:0] addr;
    logic [LOAD_DATA_W-1:0] data;
    logic [LOAD_CHECK_W-1:0] check_bits;
    void'($fscanf(fd, "%h %h %h %h", bank, addr, data, check_bits));
    wait_bank(bank, 1'b0);
    load.request.wr_valid = 1'b1;
    load.request.bank = bank[0];
    load.request.addr = addr;
    load.request.wdata = data;
    load.request.wcheck = check_bits;
    ready_at[bank] = cycle + 64'(LOAD_WR_LAT + 1);
  endtask

  task automatic do_read();
    int unsigned bank;
    logic [ashl_pkg::ITEM_ADDR_W-1:0] addr;
    read_t r;
    void'($fscanf(fd, "%h %h %h %h", bank, addr, r.data, r.check));
    wait_bank(bank, 1'b1);
    load.request.rd_valid = 1'b1;
    load.request.bank = bank[0];
    load.request.addr = addr;
    r.due = cycle + 64'(LOAD_RD_LAT);
    reads.push_back(r);
    // A read-back is a load too, so no crossing of its bank starts before it has returned
    if (ready_at[bank] <= r.due) ready_at[bank] = r.due + 1;
  endtask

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
    while (cycle < next_issue || cycle < ready_at[bank]) begin
      @(negedge clk);
      quiet();
    end
    hits.valid = 1'b1;
    hits.ctx = ctx;
    for (int l = 0; l < NUM_LAYERS; l++) hits.hits[l] = map[l];
    e.due = cycle + 64'(LAT_MATCH);
    e.number = crossing_number++;
    pending.push_back(e);
    busy_until[bank] = e.due;
    next_issue = cycle + 64'(gap);
    gap = ashl_pkg::SLOT_CYCLES;
  endtask

  // A result due after the first cycle of a reset never comes
  task automatic do_reset(bit hardware);
    int unsigned cycles;
    void'($fscanf(fd, "%d", cycles));
    while (pending.size() != 0 && pending[$].due > cycle) void'(pending.pop_back());
    if (hardware) reads.delete();
    hold_reset(cycles, hardware);
    quiet();
    next_issue = cycle + 1;
  endtask

  initial begin
    string kind;
    int unsigned cycles;

    open_vectors();
    quiet();
    hits.ctx = junk_ctx();
    hits.hits = '0;
    items.scalars = '0;
    items.err = '0;

    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "#") begin
        read_section();
        continue;
      end
      if (kind == "E") begin
        read_end();
        break;
      end
      if (kind == "G") begin
        void'($fscanf(fd, "%d", gap));
        continue;
      end
      @(negedge clk);
      quiet();
      progress = cycle;
      if (kind == "W") do_write();
      else if (kind == "R") do_read();
      else if (kind == "S") do_scalars();
      else if (kind == "X") do_crossing();
      else if (kind == "D") do_reset(1'b0);
      else if (kind == "H") do_reset(1'b1);
      else if (kind == "I") begin
        void'($fscanf(fd, "%d", cycles));
        repeat (cycles - 1) begin
          @(negedge clk);
          quiet();
        end
      end else begin
        check(1'b0, {"unknown vector command ", kind});
        break;
      end
    end
    $fclose(fd);
    if (!vectors_ended) check(1'b0, "vector file ends early");

    section = "drain";
    repeat (LAT_MATCH + LOAD_RD_LAT + 4) begin
      @(negedge clk);
      quiet();
    end
    check(pending.size() == 0, $sformatf("%0d road lists never came", pending.size()));
    check(reads.size() == 0, $sformatf("%0d reads never returned", reads.size()));
    finish_run();
  end

endmodule
