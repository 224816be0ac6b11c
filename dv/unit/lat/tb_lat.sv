// Decision unit and latency controller against a reference model
module tb_lat;
  import ashl_pkg::*;

  localparam int unsigned XoutAt = LAT_RX + LAT_SORT + LAT_FEAT + LAT_BCAST + LAT_TREE
                                    + LAT_SCORE + LAT_XFORM;
  localparam int unsigned VetoAt = L_MIN - VETO_BEFORE_LMIN;
  localparam logic [FLAG_W-1:0] UpstreamFlags = 8'b0101_1111;

  typedef struct {
    int                                  t0;
    logic [XID_W-1:0]                    xid;
    bit                                  has_dec;
    bit                                  pattern;
    crossing_ctx_t                       ctx;
    logic [GEN_W-1:0]                    gen;
    logic [NUM_CLASSES-1:0][SCORE_W-1:0] score;
    logic [NUM_CLASSES-1:0][OUT_W-1:0]   out;
    trig_cfg_t [NUM_TRIG-1:0]            menu;
  } xing_t;

  typedef struct {
    int                    serial;
    logic [DEC_WORD_W-1:0] word;
    logic [2:0][MON_W-1:0] beat;
    logic [5:0]            events;
    logic [NUM_TRIG-1:0]   candidate;
  } release_t;

  // Clock, resets and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                  rst_n;
  logic                  soft_hold;
  logic                  rst_cmd;
  logic                  soft_cmd;
  logic                  dp_rst_n;
  logic [  NUM_VETO-1:0] veto;
  logic                  dec_valid;
  logic [DEC_WORD_W-1:0] dec_word;
  logic                  mon_valid;
  logic                  mon_sop;
  logic [     MON_W-1:0] mon_data;

  assign dp_rst_n = rst_n && !soft_hold;

  ashl_csr_if csr ();
  ashl_seq_if seq ();
  ashl_xform_out_if xform_out ();
  ashl_dec_if dec_bus ();
  ashl_release_if released_bus ();

  ashl_dec u_dec (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dp_rst_ni(dp_rst_n),
      .veto_i   (veto),
      .csr      (csr),
      .xform_out(xform_out),
      .dec      (dec_bus)
  );

  ashl_lat u_lat (
      .clk_i      (clk),
      .dp_rst_ni  (dp_rst_n),
      .csr        (csr),
      .seq        (seq),
      .dec        (dec_bus),
      .dec_valid_o(dec_valid),
      .dec_word_o (dec_word),
      .mon_valid_o(mon_valid),
      .mon_sop_o  (mon_sop),
      .mon_data_o (mon_data),
      .releases   (released_bus)
  );

  // Testbench state
  int                       cyc;
  int                       passed;
  int                       failed;
  int                       serial;
  bit                       checks_on;
  xing_t                    xs            [int];
  int                       xout_at       [int];
  int                       decide_at     [int];
  release_t                 release_at    [int];
  logic      [   MON_W-1:0] mon_at        [int];

  // Sequencer and stimulus knobs
  bit                       seq_on;
  int                       seq_next;
  logic      [   XID_W-1:0] seq_xid;
  int                       latency;
  int                       p_missing;
  int                       p_wrong;
  int                       p_flag;
  int                       p_veto;
  bit                       pattern;
  int                       commit_mode;
  logic      [NUM_TRIG-1:0] pattern_trig  [       $];

  // Reference state
  trig_cfg_t [NUM_TRIG-1:0] staged;
  trig_cfg_t [NUM_TRIG-1:0] active;
  int                       acc           [NUM_TRIG];
  bit                       ref_pending;
  logic      [   XID_W-1:0] ref_first_xid;
  int                       commits_seen;
  int                       released      [string];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cyc, what);
    end
  endfunction

  function automatic void fail(string what);
    failed++;
    $display("FAIL cycle %0d: %s", cyc, what);
  endfunction

  // Random menus
  function automatic trig_cfg_t random_bit();
    trig_cfg_t   cfg;
    int unsigned factors[8] = '{0, 100, 256, 384, 512, 640, 1000, 3000};
    cfg.enable = ($urandom_range(99) < 85);
    cfg.class_sel = CLASS_W'($urandom_range(NUM_CLASSES - 1));
    cfg.source = 1'($urandom_range(1));
    if (cfg.source) begin
      cfg.thresh = 16'($signed($urandom_range(32768)) - 16384);
    end else begin
      cfg.thresh = 16'($urandom_range(49152));
    end
    cfg.prescale  = PRESCALE_W'(factors[$urandom_range(7)]);
    cfg.veto_mask = '0;
    for (int v = 0; v < NUM_VETO; v++) begin
      cfg.veto_mask[v] = ($urandom_range(99) < 25);
    end
    return cfg;
  endfunction

  function automatic void random_menu();
    for (int b = 0; b < NUM_TRIG; b++) begin
      staged[b] = random_bit();
    end
    csr.menu = staged;
  endfunction

  function automatic void pattern_menu();
    int unsigned factors[4] = '{256, 384, 512, 0};
    staged = '0;
    for (int b = 0; b < 4; b++) begin
      staged[b].enable   = 1'b1;
      staged[b].source   = 1'b1;
      staged[b].thresh   = 16'h8000;
      staged[b].prescale = PRESCALE_W'(factors[b]);
    end
    csr.menu = staged;
  endfunction

  // Reference decision
  function automatic release_t expect_release(xing_t x, logic [NUM_VETO-1:0] v, bit decided);
    release_t r;
    logic [NUM_TRIG-1:0] trig;
    logic [NUM_TRIG-1:0] candidate;
    logic accept;
    bit clean;
    bit matched;
    trig = '0;
    candidate = '0;
    clean = (x.ctx.flags == '0);
    if (decided) begin
      for (int b = 0; b < NUM_TRIG; b++) begin
        trig_cfg_t m;
        bit ok;
        bit pass;
        int f;
        m = x.menu[b];
        if (m.source) begin
          ok = $signed(x.score[m.class_sel]) >= $signed(m.thresh);
        end else begin
          ok = x.out[m.class_sel] >= m.thresh;
        end
        candidate[b] = m.enable && ok;
        pass = m.enable && ok && ((m.veto_mask & v) == '0);
        if (clean && pass) begin
          acc[b] += 256;
          f = (int'(m.prescale) > 256) ? int'(m.prescale) : 256;
          if (acc[b] >= f) begin
            acc[b] -= f;
            trig[b] = 1'b1;
          end
        end
      end
    end
    accept = |trig;
    matched = decided && (x.ctx.xid == x.xid);
    r.serial = serial;
    r.beat = '0;
    r.events = '0;
    r.candidate = '0;
    if (!matched) begin
      r.word = {x.xid, 8'h20, 2'b00, 1'b0, csr.cfg.default_accept, csr.cfg.default_trig};
      r.beat[0] = {16'h0, 16'h0, 8'h0, 8'h20, 3'b000, 1'b0, x.xid};
      r.events[2] = 1'b1;
    end else begin
      r.beat[0] = {16'h0, x.gen, 8'h0, x.ctx.flags, 3'b000, x.ctx.bank, x.xid};
      r.events = {
        x.ctx.flags[FLAG_LINK],
        x.ctx.sbe,
        x.ctx.flags[FLAG_MODEL],
        1'b0,
        x.ctx.flags[FLAG_XFORM],
        x.ctx.flags[FLAG_CASCADE]
      };
      if (clean) begin
        r.word = {x.xid, 8'h00, 2'b00, x.ctx.bank, accept, trig};
        r.candidate = candidate;
        r.beat[1] = x.score;
        r.beat[2] = x.out;
      end else begin
        r.word = {
          x.xid, x.ctx.flags, 2'b00, x.ctx.bank, csr.cfg.default_accept, csr.cfg.default_trig
        };
      end
    end
    return r;
  endfunction

  function automatic xing_t new_crossing(int t0, logic [XID_W-1:0] xid);
    xing_t x;
    x.t0 = t0;
    x.xid = xid;
    x.pattern = pattern;
    x.has_dec = ($urandom_range(99) >= p_missing);
    x.ctx.xid = xid;
    if ($urandom_range(99) < p_wrong) begin
      x.ctx.xid = xid - XID_W'($urandom_range(69, 20));
    end
    x.ctx.bank  = 1'($urandom_range(1));
    x.ctx.flags = '0;
    if ($urandom_range(99) < p_flag) begin
      while (x.ctx.flags == '0) begin
        x.ctx.flags = FLAG_W'($urandom) & UpstreamFlags;
      end
    end
    x.ctx.sbe = ($urandom_range(99) < 10);
    x.gen = GEN_W'($urandom);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      x.score[c] = SCORE_W'($urandom);
      x.out[c]   = OUT_W'($urandom);
    end
    x.menu = '0;
    return x;
  endfunction

  // Output checks
  function automatic void check_outputs();
    logic [5:0] events;
    events = {
      csr.link_flagged,
      csr.model_sbe,
      csr.model_dbe,
      csr.missing,
      csr.xform_flagged,
      csr.cascade_error
    };
    if (release_at.exists(cyc)) begin
      release_t r;
      r = release_at[cyc];
      check(dec_valid === 1'b1 && dec_word === r.word, $sformatf(
            "decision of serial %0d: valid %b word %h, expected %h",
            r.serial,
            dec_valid,
            dec_word,
            r.word
            ));
      check(mon_valid === 1'b1 && mon_sop === 1'b1 && mon_data === r.beat[0], $sformatf(
            "monitoring beat 0: %h, expected %h", mon_data, r.beat[0]));
      check(events === r.events, $sformatf("events %b, expected %b", events, r.events));
      check(
          released_bus.valid === 1'b1 && released_bus.word === r.word
            && released_bus.gen === r.beat[0][32+:GEN_W]
            && released_bus.candidate === r.candidate
            && released_bus.score === r.beat[1] && released_bus.out === r.beat[2],
          $sformatf(
          "released crossing: valid %b candidates %b, expected %b",
          released_bus.valid,
          released_bus.candidate,
          r.candidate
          ));
      if (r.word[12+FLAG_MISSING]) begin
        released[$sformatf("L=%0d missing", latency)]++;
      end else if (r.word[19:12] != '0) begin
        released[$sformatf("L=%0d flagged", latency)]++;
      end else begin
        released[$sformatf("L=%0d clean", latency)]++;
      end
      mon_at[cyc+1] = r.beat[1];
      mon_at[cyc+2] = r.beat[2];
      if (xs[r.serial].pattern && r.word[19:12] == '0) begin
        pattern_trig.push_back(dec_word[NUM_TRIG-1:0]);
      end
      xs.delete(r.serial);
      release_at.delete(cyc);
    end else begin
      if (dec_valid !== 1'b0) fail("decision outside a release slot");
      if (released_bus.valid !== 1'b0) fail("released crossing outside a release slot");
      if (mon_sop !== 1'b0) fail("monitoring start outside a release slot");
      if (events !== '0) fail($sformatf("events %b outside a release slot", events));
      if (mon_at.exists(cyc)) begin
        check(mon_valid === 1'b1 && mon_data === mon_at[cyc], $sformatf(
              "monitoring beat: valid %b data %h, expected %h", mon_valid, mon_data, mon_at[cyc]));
        mon_at.delete(cyc);
      end else if (mon_valid !== 1'b0) begin
        fail("monitoring beat outside a record");
      end
    end
    if (checks_on) begin
      if (csr.menu_pending !== ref_pending) begin
        fail($sformatf("menu pending %b, expected %b", csr.menu_pending, ref_pending));
      end
      if (csr.menu_first_xid !== ref_first_xid) begin
        fail($sformatf("first crossing %h, expected %h", csr.menu_first_xid, ref_first_xid));
      end
    end
  endfunction

  // Drop everything in flight
  function automatic void flush();
    int keys[$];
    foreach (release_at[c]) if (c > cyc) keys.push_back(c);
    foreach (keys[i]) begin
      xs.delete(release_at[keys[i]].serial);
      release_at.delete(keys[i]);
    end
    keys.delete();
    foreach (mon_at[c]) if (c > cyc) keys.push_back(c);
    foreach (keys[i]) mon_at.delete(keys[i]);
    xout_at.delete();
    decide_at.delete();
    seq_on = 1'b0;
    for (int b = 0; b < NUM_TRIG; b++) acc[b] = 0;
  endfunction

  // Inputs and reference step
  function automatic void drive_inputs();
    bit strobe;
    bit entered;
    bit running;
    running = rst_cmd && !soft_cmd;
    rst_n = rst_cmd;
    soft_hold = soft_cmd;
    seq.t0 = 1'b0;
    xform_out.valid = 1'b0;
    csr.menu_commit = 1'b0;
    for (int v = 0; v < NUM_VETO; v++) veto[v] = ($urandom_range(99) < p_veto);

    if (!running) flush();

    // Sequencer
    if (seq_on && cyc == seq_next) begin
      xing_t x;
      serial++;
      x = new_crossing(cyc, seq_xid);
      xs[serial] = x;
      seq.t0 = 1'b1;
      seq.xid = seq_xid;
      if (x.has_dec) begin
        xout_at[cyc+XoutAt]   = serial;
        decide_at[cyc+VetoAt] = serial;
      end else begin
        release_at[cyc+latency] = expect_release(x, '0, 1'b0);
      end
      seq_next += SLOT_CYCLES;
      seq_xid++;
    end

    // Menu commit strobe
    strobe = (commit_mode == 1) || (commit_mode == 2 && xout_at.exists(cyc)) ||
        (commit_mode == 3 && xout_at.exists(cyc + 1));
    if (strobe) commit_mode = 0;
    csr.menu_commit = strobe;

    // Decision at the veto sample, before any commit of this cycle clears the accumulators
    if (decide_at.exists(cyc)) begin
      int s;
      s = decide_at[cyc];
      release_at[xs[s].t0+latency] = expect_release(xs[s], veto, 1'b1);
      release_at[xs[s].t0+latency].serial = s;
      decide_at.delete(cyc);
    end

    // Crossing into the decision unit
    entered = 1'b0;
    if (xout_at.exists(cyc)) begin
      int s;
      s = xout_at[cyc];
      xform_out.valid = 1'b1;
      xform_out.ctx = xs[s].ctx;
      xform_out.gen = xs[s].gen;
      xform_out.score = xs[s].score;
      xform_out.out = xs[s].out;
      entered = running;
      if (ref_pending && entered) begin
        active = staged;
        ref_first_xid = xs[s].ctx.xid;
        for (int b = 0; b < NUM_TRIG; b++) acc[b] = 0;
        commits_seen++;
      end
      xs[s].menu = active;
      xout_at.delete(cyc);
    end

    // Commit state for the next cycle
    if (!rst_n) begin
      ref_pending = 1'b0;
      ref_first_xid = '0;
      active = '0;
    end else if (ref_pending) begin
      ref_pending = !entered;
    end else begin
      ref_pending = strobe;
    end
  endfunction

  task automatic step();
    @(negedge clk);
    cyc++;
    check_outputs();
    drive_inputs();
  endtask

  task automatic run_cycles(int n);
    repeat (n) step();
  endtask

  task automatic start_seq(int delay);
    seq_on   = 1'b1;
    seq_next = cyc + 1 + delay;
    seq_xid  = XID_W'($urandom);
  endtask

  // Soft reset with new settings
  task automatic soft_reset(int new_latency);
    soft_cmd = 1'b1;
    run_cycles(4);
    latency = new_latency;
    csr.cfg.latency = LAT_W'(new_latency);
    csr.cfg.default_trig = NUM_TRIG'($urandom);
    csr.cfg.default_accept = 1'($urandom_range(1));
    run_cycles(2);
    soft_cmd = 1'b0;
    start_seq($urandom_range(5));
  endtask

  // Wait for every release
  task automatic drain();
    seq_on = 1'b0;
    while (release_at.size() != 0 || xout_at.size() != 0) step();
    run_cycles(4);
  endtask

  task automatic check_pattern();
    int count;
    count = pattern_trig.size();
    check(count > 30, $sformatf("%0d clean crossings in the prescale pattern", count));
    for (int i = 0; i < count; i++) begin
      check(pattern_trig[i][0] == 1'b1, $sformatf("factor 256, crossing %0d", i));
      check(pattern_trig[i][1] == (i % 3 != 0), $sformatf("factor 384, crossing %0d", i));
      check(pattern_trig[i][2] == (i % 2 != 0), $sformatf("factor 512, crossing %0d", i));
      check(pattern_trig[i][3] == 1'b1, $sformatf("factor 0, crossing %0d", i));
      check(pattern_trig[i][7:4] == '0, $sformatf("disabled bits, crossing %0d", i));
    end
    pattern_trig.delete();
  endtask

  task automatic expect_commit(int commits_before);
    int taken;
    taken = commits_seen - commits_before;
    check(taken == 1, $sformatf("%0d commits taken, expected 1", taken));
  endtask

  initial begin
    int commits_before;

    cyc = 0;
    passed = 0;
    failed = 0;
    serial = 0;
    checks_on = 1'b0;
    seq_on = 1'b0;
    commit_mode = 0;
    commits_seen = 0;
    pattern = 1'b0;
    p_missing = 0;
    p_wrong = 0;
    p_flag = 0;
    p_veto = 15;
    latency = 76;
    ref_pending = 1'b0;
    ref_first_xid = '0;
    active = '0;
    staged = '0;
    for (int b = 0; b < NUM_TRIG; b++) acc[b] = 0;
    rst_cmd = 1'b0;
    soft_cmd = 1'b1;
    rst_n = 1'b0;
    soft_hold = 1'b1;
    veto = '0;
    seq.t0 = 1'b0;
    seq.xid = '0;
    xform_out.valid = 1'b0;
    xform_out.ctx = '0;
    xform_out.gen = '0;
    xform_out.score = '0;
    xform_out.out = '0;
    csr.cfg = '0;
    csr.cfg.latency = LAT_W'(latency);
    csr.cfg.default_trig = 8'h81;
    csr.cfg.default_accept = 1'b1;
    csr.menu = '0;
    csr.menu_commit = 1'b0;
    csr.soft_reset = 1'b0;

    // Hardware reset
    run_cycles(1);
    checks_on = 1'b1;
    run_cycles(5);
    rst_cmd = 1'b1;
    run_cycles(3);
    soft_cmd = 1'b0;
    start_seq(0);

    // L = 76, reset menu
    random_menu();
    p_flag = 10;
    run_cycles(20 * SLOT_CYCLES);

    // Commit between crossings
    commits_before = commits_seen;
    commit_mode = 1;
    run_cycles(2 * SLOT_CYCLES);
    expect_commit(commits_before);
    p_missing = 8;
    p_wrong = 5;
    p_flag = 20;
    run_cycles(200 * SLOT_CYCLES);

    // Commit in a crossing cycle
    random_menu();
    commits_before = commits_seen;
    commit_mode = 2;
    while (commit_mode != 0) step();
    commit_mode = 1;
    run_cycles(2 * SLOT_CYCLES);
    expect_commit(commits_before);
    run_cycles(50 * SLOT_CYCLES);

    // Commit one cycle ahead
    random_menu();
    commits_before = commits_seen;
    commit_mode = 3;
    while (commit_mode != 0) step();
    run_cycles(2 * SLOT_CYCLES);
    expect_commit(commits_before);
    run_cycles(50 * SLOT_CYCLES);

    // Soft reset mid-stream, L = 88
    soft_reset(88);
    run_cycles(150 * SLOT_CYCLES);

    // Prescale factors
    drain();
    pattern_menu();
    p_missing = 0;
    p_wrong = 0;
    p_flag = 30;
    p_veto = 0;
    commits_before = commits_seen;
    commit_mode = 1;
    start_seq(3);
    pattern = 1'b1;
    run_cycles(3);
    run_cycles(80 * SLOT_CYCLES);
    pattern = 1'b0;
    drain();
    expect_commit(commits_before);
    check_pattern();

    // L = 176, commit while running
    p_missing = 8;
    p_wrong = 5;
    p_flag = 20;
    p_veto = 15;
    random_menu();
    soft_reset(176);
    run_cycles(60 * SLOT_CYCLES);
    commits_before = commits_seen;
    commit_mode = 1;
    run_cycles(3 * SLOT_CYCLES);
    expect_commit(commits_before);
    run_cycles(100 * SLOT_CYCLES);

    // Soft reset with a pending commit
    random_menu();
    commits_before = commits_seen;
    soft_cmd = 1'b1;
    commit_mode = 1;
    run_cycles(6);
    soft_cmd = 1'b0;
    start_seq(2);
    run_cycles(100 * SLOT_CYCLES);
    expect_commit(commits_before);
    drain();

    // Back to L = 76
    soft_reset(76);
    run_cycles(100 * SLOT_CYCLES);
    drain();

    foreach (released[kind]) $display("released %s: %0d", kind, released[kind]);
    $display("lat: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lat: failures");
    $finish;
  end

endmodule
