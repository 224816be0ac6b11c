// Unit testbench of the combination builder, driven from vectors of the reference model
module tb_comb;
  import ashl_trk_pkg::*;

  localparam string UNIT = "trk_comb";
  localparam string FOLDER = "build/trk_unit_comb";
  localparam bit JUNK_INPUTS = 1'b1;

  typedef struct {
    longint unsigned due;
    int number;
    trk_ctx_t ctx;
    int unsigned count;
    slot_t [NUM_SLOTS-1:0] slot;
  } expect_t;

  `include "tb_trk_unit.svh"

  ashl_trk_road_if roads ();
  ashl_trk_hits_if lists ();
  ashl_trk_slot_if slots ();

  ashl_trk_comb u_dut (
      .clk_i    (clk),
      .dp_rst_ni(dp_rst_n),
      .roads    (roads),
      .lists    (lists),
      .slots    (slots)
  );

  `include "tb_trk_unit_score.svh"

  // Stub lists of the four copies, the answer of the read port
  stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] list_entry[NUM_COPIES];
  logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] list_count[NUM_COPIES];
  stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] junk_entry;
  logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] junk_count;
  longint unsigned copy_busy_until[NUM_COPIES] = '{0, 0, 0, 0};
  bit copy_busy[NUM_COPIES] = '{0, 0, 0, 0};

  always_comb begin
    if (lists.rd_valid) begin
      lists.rd_count = list_count[lists.rd_copy];
      lists.rd_entry = list_entry[lists.rd_copy];
    end else begin
      lists.rd_count = junk_count;
      lists.rd_entry = junk_entry;
    end
  end

  function automatic stub_entry_t junk_stub();
    return stub_entry_t'({$urandom, $urandom});
  endfunction

  // A copy that no crossing in flight reads is rewritten all the time, as by the stub former
  always @(negedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) junk_count[l] = LIST_COUNT_W'($urandom);
    for (int i = 0; i < NUM_LAYERS * LIST_DEPTH; i++) junk_entry[i/LIST_DEPTH][i%LIST_DEPTH] = junk_stub();
    for (int k = 0; k < NUM_COPIES; k++) begin
      copy_busy[k] = copy_busy_until[k] >= cycle;
      if (!copy_busy[k]) begin
        for (int l = 0; l < NUM_LAYERS; l++) list_count[k][l] = LIST_COUNT_W'($urandom);
        for (int i = 0; i < NUM_LAYERS * LIST_DEPTH; i++) begin
          list_entry[k][i/LIST_DEPTH][i%LIST_DEPTH] = junk_stub();
        end
      end
    end
  end

  function automatic road_t junk_road();
    road_t road;
    road = road_t'({$urandom, $urandom, $urandom});
    road.valid = 1'b0;
    return road;
  endfunction

  task automatic quiet();
    roads.valid = 1'b0;
  endtask

  // Junk outside the strobe, which the driver writes over in its own cycle
  longint unsigned strobe_cycle = '1;

  always @(negedge clk) begin
    if (!hold_inputs && cycle != strobe_cycle) begin
      roads.ctx = junk_ctx();
      for (int r = 0; r < NUM_ROADS; r++) roads.road[r] = road_t'({$urandom, $urandom, $urandom});
    end
  end

  // Reads only while a crossing is in flight, from its own copy
  always @(posedge clk) begin
    if (started && lists.rd_valid && !copy_busy[lists.rd_copy]) begin
      check(1'b0, $sformatf("list read of copy %0d, which no crossing in flight uses", lists.rd_copy));
    end
  end

  function automatic string slot_text(slot_t slot);
    string text;
    text = $sformatf("valid %0d road %0d comb %0d set %0d variant %0d pattern %0d hits %02x stubs %02x",
                     slot.valid, slot.road, slot.comb, slot.set, slot.variant, slot.pattern,
                     slot.hits, slot.stub_valid);
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (slot.stub_valid[l]) begin
        text = {text, $sformatf(" L%0d %0d/%04x/%03x", l, slot.stub[l], slot.phi[l], slot.z[l])};
      end
    end
    return text;
  endfunction

  // Stub numbers and coordinates are compared on the layers that took a stub
  function automatic bit same_slot(slot_t seen, slot_t wanted);
    if (seen.valid != wanted.valid || seen.road != wanted.road || seen.comb != wanted.comb ||
        seen.set != wanted.set || seen.variant != wanted.variant ||
        seen.pattern != wanted.pattern || seen.hits != wanted.hits ||
        seen.stub_valid != wanted.stub_valid) begin
      return 1'b0;
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (wanted.stub_valid[l] && (seen.stub[l] != wanted.stub[l] || seen.phi[l] != wanted.phi[l] ||
                                   seen.z[l] != wanted.z[l])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic compare_result(expect_t e);
    string what;
    what = "";
    if (slots.ctx != e.ctx) what = {"ctx ", ctx_text(slots.ctx), ", expected ", ctx_text(e.ctx)};
    for (int i = 0; i < NUM_SLOTS && what == ""; i++) begin
      if (i < int'(e.count) ? !same_slot(slots.slot[i], e.slot[i]) : slots.slot[i].valid) begin
        what = $sformatf("slot %0d %s, expected %s", i, slot_text(slots.slot[i]),
                         i < int'(e.count) ? slot_text(e.slot[i]) : "valid 0");
      end
    end
    check(what == "", $sformatf("crossing %0d: %s", e.number, what));
  endtask

  // Slot scoreboard
  always @(negedge clk) begin
    if (started) score_result(slots.valid, slots.ctx.xid, "slots");
  end

  task automatic do_crossing();
    expect_t e;
    trk_ctx_t ctx;
    int unsigned road_count;
    int unsigned pattern;
    int unsigned mask;
    logic [PATTERN_DATA_W-1:0] word;
    road_t [NUM_ROADS-1:0] road;
    int unsigned count[NUM_LAYERS];
    int unsigned entries;
    int unsigned ss;
    int unsigned phi;
    int unsigned z;
    stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] entry;
    int unsigned field[25];

    read_ctx(ctx);
    void'($fscanf(fd, "%h", road_count));
    for (int r = 0; r < NUM_ROADS; r++) road[r] = junk_road();
    for (int r = 0; r < int'(road_count); r++) begin
      void'($fscanf(fd, "%h %h %h", pattern, word, mask));
      road[r].valid = 1'b1;
      road[r].pattern = PATTERN_IDX_W'(pattern);
      road[r].word = pattern_t'(word);
      road[r].hits = NUM_LAYERS'(mask);
    end
    // Entries past the count are junk unless the vector names them
    for (int l = 0; l < NUM_LAYERS; l++) begin
      void'($fscanf(fd, "%h %h", count[l], entries));
      for (int i = 0; i < LIST_DEPTH; i++) entry[l][i] = junk_stub();
      for (int i = 0; i < int'(entries); i++) begin
        void'($fscanf(fd, "%h %h %h", ss, phi, z));
        entry[l][i] = '{ss: SS_W'(ss), phi: PHI_W'(phi), z: Z_W'(z)};
      end
    end
    read_ctx(e.ctx);
    void'($fscanf(fd, "%h", e.count));
    e.slot = '0;
    for (int i = 0; i < int'(e.count); i++) begin
      for (int f = 0; f < 25; f++) void'($fscanf(fd, "%h", field[f]));
      e.slot[i].valid = 1'b1;
      e.slot[i].road = ROAD_IDX_W'(field[0]);
      e.slot[i].comb = COMB_IDX_W'(field[1]);
      e.slot[i].set = SET_W'(field[2]);
      e.slot[i].variant = VARIANT_W'(field[3]);
      e.slot[i].pattern = PATTERN_IDX_W'(field[4]);
      e.slot[i].hits = NUM_LAYERS'(field[5]);
      e.slot[i].stub_valid = NUM_LAYERS'(field[6]);
      for (int l = 0; l < NUM_LAYERS; l++) begin
        e.slot[i].stub[l] = STUB_IDX_W'(field[7+l]);
        e.slot[i].phi[l] = PHI_W'(field[13+l]);
        e.slot[i].z[l] = Z_W'(field[19+l]);
      end
    end

    wait_until(next_issue);
    strobe_cycle = cycle;
    roads.valid = 1'b1;
    roads.ctx = ctx;
    roads.road = road;
    for (int l = 0; l < NUM_LAYERS; l++) list_count[ctx.copy][l] = LIST_COUNT_W'(count[l]);
    list_entry[ctx.copy] = entry;
    copy_busy_until[ctx.copy] = cycle + 64'(LAT_COMB);
    copy_busy[ctx.copy] = 1'b1;
    e.due = cycle + 64'(LAT_COMB);
    queue_crossing(e);
  endtask

  task automatic do_reset();
    int unsigned cycles;
    void'($fscanf(fd, "%d", cycles));
    drop_late_results();
    hold_reset(cycles, 1'b1);
  endtask

  task automatic run_command(string kind, output bit known);
    known = 1'b1;
    case (kind)
      "X": do_crossing();
      "D", "H": do_reset();
      default: known = 1'b0;
    endcase
  endtask

  initial begin
    open_vectors();
    roads.ctx = junk_ctx();
    for (int r = 0; r < NUM_ROADS; r++) roads.road[r] = junk_road();
    lists.valid = 1'b0;
    lists.ctx = junk_ctx();
    lists.hits = '0;
    quiet();

    run_vectors();

    drain(LAT_COMB + 4);
    check(pending.size() == 0, $sformatf("%0d slot sets never came", pending.size()));
    finish_run();
  end

endmodule
