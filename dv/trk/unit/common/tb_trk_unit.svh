// Clock, resets, checks, watchdog and vector reading of the track unit benches

  localparam int unsigned WATCHDOG_CYCLES = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_rst_n = 1'b0;
  bit started = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned progress = 0;

  int unsigned passed = 0;
  int unsigned failed = 0;
  string section = "startup";
  int crossing_number = 0;
  int fd = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("%s: FAIL at cycle %0d in %s: %s", UNIT, cycle, section, what);
    end
  endfunction

  task automatic finish_run();
    $display("%s: %0d passed, %0d failed", UNIT, passed, failed);
    if (failed != 0) $fatal(1, "%s: failures", UNIT);
    $finish;
  endtask

  // A bench that stops moving fails rather than hangs
  always @(posedge clk) begin
    if (cycle > progress + 64'(WATCHDOG_CYCLES)) begin
      check(1'b0, $sformatf("watchdog, nothing happened for %0d cycles", WATCHDOG_CYCLES));
      finish_run();
    end
  end

  task automatic open_vectors();
    string folder;
    if (!$value$plusargs("vectors=%s", folder)) folder = FOLDER;
    fd = $fopen({folder, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("%s: 0 passed, 1 failed (no vectors in %s)", UNIT, folder);
      $fatal(1, "%s: no vectors", UNIT);
    end
  endtask

  // The file ends with the number of crossings it holds, so a cut file fails
  bit vectors_ended = 1'b0;

  task automatic read_end();
    int unsigned crossings;
    void'($fscanf(fd, "%d", crossings));
    check(crossings == crossing_number, $sformatf("%0d crossings read, the file holds %0d",
                                                  crossing_number, crossings));
    vectors_ended = 1'b1;
  endtask

  task automatic read_section();
    string text;
    void'($fgets(text, fd));
    section = text.len() > 2 ? text.substr(1, text.len() - 2) : "";
  endtask

  // Context fields in the order of the vector files
  task automatic read_ctx(output trk_ctx_t ctx);
    int unsigned field[12];
    void'($fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h", field[0], field[1], field[2], field[3],
                  field[4], field[5], field[6], field[7], field[8], field[9], field[10], field[11]));
    ctx.xid = ashl_pkg::XID_W'(field[0]);
    ctx.bank = field[1][0];
    ctx.copy = COPY_W'(field[2]);
    ctx.flags = ashl_pkg::FLAG_W'(field[3]);
    ctx.sbe = field[4][0];
    ctx.trunc = NUM_TRUNC'(field[5]);
    ctx.counts.stubs = STUB_COUNT_W'(field[6]);
    ctx.counts.drop_layer = STUB_COUNT_W'(field[7]);
    ctx.counts.drop_range = STUB_COUNT_W'(field[8]);
    ctx.counts.drop_list = STUB_COUNT_W'(field[9]);
    ctx.counts.roads = ROAD_COUNT_W'(field[10]);
    ctx.counts.fits = SLOT_COUNT_W'(field[11]);
  endtask

  function automatic string ctx_text(trk_ctx_t ctx);
    return $sformatf(
        "xid %03x bank %0d copy %0d flags %02x sbe %0d trunc %02x stubs %0d drops %0d/%0d/%0d roads %0d fits %0d",
        ctx.xid, ctx.bank, ctx.copy, ctx.flags, ctx.sbe, ctx.trunc, ctx.counts.stubs,
        ctx.counts.drop_layer, ctx.counts.drop_range, ctx.counts.drop_list, ctx.counts.roads,
        ctx.counts.fits);
  endfunction

  function automatic trk_ctx_t junk_ctx();
    return trk_ctx_t'({$urandom, $urandom, $urandom});
  endfunction

  // Crossings in flight and their spacing
  expect_t pending[$];
  longint unsigned next_issue = 0;
  int unsigned gap = ashl_pkg::SLOT_CYCLES;
  bit hold_inputs = 1'b1;

  task automatic next_cycle();
    @(negedge clk);
    quiet();
  endtask

  task automatic wait_until(longint unsigned due);
    while (cycle < due) next_cycle();
  endtask

  task automatic queue_crossing(expect_t e);
    e.number = crossing_number++;
    pending.push_back(e);
    next_issue = cycle + 64'(gap);
    gap = ashl_pkg::SLOT_CYCLES;
  endtask

  // A result due after the first cycle of a reset never comes
  task automatic drop_late_results();
    while (pending.size() != 0 && pending[$].due > cycle) void'(pending.pop_back());
  endtask

  // Reset for a number of cycles, the first one counted in the current cycle
  task automatic hold_reset(int unsigned cycles, bit hardware);
    dp_rst_n = 1'b0;
    if (hardware) rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    dp_rst_n = 1'b1;
    rst_n = 1'b1;
    started = 1'b1;
    progress = cycle;
    quiet();
    next_issue = cycle + 1;
  endtask

  // Settings take no cycle, and every other command starts on a new one. J
  // is refused by a unit whose inputs stay held.
  task automatic run_vectors();
    string kind;
    int unsigned value;
    bit known;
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
      if (kind == "J" && JUNK_INPUTS) begin
        void'($fscanf(fd, "%d", value));
        hold_inputs = value == 0;
        continue;
      end
      next_cycle();
      progress = cycle;
      if (kind == "I") begin
        void'($fscanf(fd, "%d", value));
        repeat (value - 1) next_cycle();
      end else begin
        run_command(kind, known);
        if (!known) begin
          check(1'b0, {"unknown vector command ", kind});
          break;
        end
      end
    end
    $fclose(fd);
    if (!vectors_ended) check(1'b0, "vector file ends early");
  endtask

  task automatic drain(int unsigned cycles);
    section = "drain";
    repeat (cycles) next_cycle();
  endtask
