// Spy buffer and rate counters against a reference model
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_mon;
  import ashl_pkg::*;

  localparam int FeatAt = 12;
  localparam int NumCounts = 2 * NUM_TRIG + 3;

  typedef struct {
    logic [XID_W-1:0]      xid;
    logic [DEC_WORD_W-1:0] word;
    logic [GEN_W-1:0]      gen;
    logic [NUM_TRIG-1:0]   candidate;
    logic [63:0]           score;
    logic [63:0]           out;
    logic [15:0]           feature[NUM_FEATURES];
  } xing_t;

  typedef struct {
    bit          err;
    logic [31:0] data;
    logic [31:0] mask;
    string       what;
  } answer_t;

  typedef struct {
    logic [XID_W-1:0] xid;
    bit               beat;
    logic [15:0]      feature[FEAT_UNITS];
  } beat_t;

  // Clock, resets and units
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic frozen;
  logic rate_done;
  int   cyc;

  ashl_reg_request_if spy_req ();
  ashl_reg_request_if rate_req ();
  ashl_feat_if feat ();
  ashl_release_if releases ();

  ashl_mon_spy u_spy (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dp_rst_ni(dp_rst_n),
      .req      (spy_req),
      .feat     (feat),
      .releases (releases),
      .frozen_o (frozen)
  );

  ashl_mon_rate u_rate (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dp_rst_ni(dp_rst_n),
      .req      (rate_req),
      .releases (releases),
      .done_o   (rate_done)
  );

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL cycle %0d: %s", cyc, what);
    end
  endfunction

  // Crossing source, with features at T0 + 12 and 13 and the release at T0 + L

  bit                seq_on;
  int                driven_cycle;
  int                seq_next;
  logic  [XID_W-1:0] seq_xid;
  int                latency;
  int                p_flag;
  xing_t             rel_at       [int];
  beat_t             feat_at      [int];
  int                driven;

  function automatic xing_t new_crossing(logic [XID_W-1:0] xid);
    xing_t x;
    logic [FLAG_W-1:0] flags;
    x.xid = xid;
    flags = '0;
    if ($urandom_range(99) < p_flag) flags = FLAG_W'(1 << $urandom_range(6));
    x.word = {xid, flags, 2'b00, 1'($urandom), 1'b0, 8'($urandom & $urandom)};
    x.word[NUM_TRIG] = x.word[NUM_TRIG-1:0] != '0;
    x.gen = GEN_W'($urandom);
    x.candidate = NUM_TRIG'($urandom) | x.word[NUM_TRIG-1:0];
    x.score = flags != '0 ? '0 : {$urandom, $urandom};
    x.out = flags != '0 ? '0 : {$urandom, $urandom};
    foreach (x.feature[f]) x.feature[f] = 16'($urandom);
    return x;
  endfunction

  // Next-cycle stimulus
  always @(negedge clk) begin
    cyc <= cyc + 1;
  end

  function automatic void drive_cycle(int c);
    driven_cycle = c;
    driven = c;
    if (seq_on && dp_rst_n && c == seq_next) begin
      xing_t x;
      beat_t b;
      x = new_crossing(seq_xid);
      rel_at[c+latency] = x;
      for (int beat = 0; beat < FEAT_BEATS; beat++) begin
        b.xid  = seq_xid;
        b.beat = 1'(beat);
        for (int u = 0; u < FEAT_UNITS; u++) b.feature[u] = x.feature[beat*FEAT_UNITS+u];
        feat_at[c+FeatAt+beat] = b;
      end
      seq_xid  = seq_xid + 1'b1;
      seq_next = c + SLOT_CYCLES;
    end

    feat.valid = 1'b0;
    feat.beat = 1'b0;
    feat.ctx = '0;
    feat.feature = '0;
    if (feat_at.exists(c)) begin
      feat.valid = 1'b1;
      feat.beat = feat_at[c].beat;
      feat.ctx.xid = feat_at[c].xid;
      for (int u = 0; u < FEAT_UNITS; u++) feat.feature[u] = feat_at[c].feature[u];
      feat_at.delete(c);
    end

    releases.valid = 1'b0;
    releases.word = 'x;
    releases.gen = 'x;
    releases.candidate = 'x;
    releases.score = 'x;
    releases.out = 'x;
    if (rel_at.exists(c)) begin
      releases.valid = 1'b1;
      releases.word = rel_at[c].word;
      releases.gen = rel_at[c].gen;
      releases.candidate = rel_at[c].candidate;
      releases.score = rel_at[c].score;
      releases.out = rel_at[c].out;
    end
  endfunction

  // Reference model

  localparam int Idle = 0;
  localparam int Armed = 1;
  localparam int Triggered = 2;
  localparam int Frozen = 3;

  // Spy buffer
  int             m_state;
  bit             m_force;
  int             m_remaining;
  int             m_count;
  logic    [11:0] m_newest;
  logic    [ 7:0] m_mask;
  bit             m_on_error;
  bit             m_on_match;
  logic    [11:0] m_match_xid;
  int             m_post;
  int             m_word;
  int             m_record;
  xing_t          m_records          [        $];
  logic    [15:0] m_feature          [int]       [NUM_FEATURES];
  bit             m_running;
  logic    [ 2:0] m_command;

  // Rate counters
  int             r_interval;
  int             r_elapsed;
  int             r_live             [NumCounts];
  int             r_snap             [NumCounts];
  int             r_status;

  answer_t        spy_expect         [        $];
  answer_t        rate_expect        [        $];

  // Coverage
  int             freezes;
  int             record_words;
  int             stale_reads;
  int             intervals;
  int             long_frozen_rearms;
  int             frozen_since;
  int             freeze_edges       [        4];
  int             done_cycles        [        $];

  function automatic void model_reset();
    m_state = Idle;
    m_force = 0;
    m_remaining = 0;
    m_count = 0;
    m_newest = '0;
    m_mask = '0;
    m_on_error = 0;
    m_on_match = 0;
    m_match_xid = '0;
    m_post = 0;
    m_word = 0;
    m_record = 0;
    m_records.delete();
    m_running  = 0;
    m_command  = '0;
    r_interval = 0;
    r_elapsed  = 0;
    r_status   = 0;
    foreach (r_live[k]) r_live[k] = 0;
    foreach (r_snap[k]) r_snap[k] = 0;
    spy_expect.delete();
    rate_expect.delete();
  endfunction

  function automatic logic [31:0] record_word(xing_t x, int w);
    case (w)
      32: return x.score[31:0];
      33: return x.score[63:32];
      34: return x.out[31:0];
      35: return x.out[63:32];
      36: return x.word;
      37: return {1'b1, 15'h0, x.gen};
      default: return {x.feature[2*w+1], x.feature[2*w]};
    endcase
  endfunction

  // Spy page answer, from the state before this cycle's update
  function automatic answer_t spy_answer(bit we, logic [15:0] addr, logic [31:0] wdata);
    answer_t a;
    a.err  = 0;
    a.data = '0;
    a.mask = '1;
    a.what = $sformatf("spy %s %h", we ? "write" : "read", addr);
    case (addr)
      REG_SPY_CTRL: begin
        a.data[1:0] = 2'(m_state);
        a.err = we && $countones(wdata[2:0]) > 1;
      end
      REG_SPY_TRIG: begin
        a.data = {4'h0, m_match_xid, 6'h0, m_on_match, m_on_error, m_mask};
        a.err  = we && (m_state == Armed || m_state == Triggered);
      end
      REG_SPY_POST: begin
        a.data = 32'(m_post);
        a.err  = we && (m_state == Armed || m_state == Triggered);
      end
      REG_SPY_STATUS: a.data = {11'h0, 5'(m_count), 4'h0, m_newest};
      REG_SPY_ADDR: begin
        a.data = {20'h0, 4'(m_record), 2'b00, 6'(m_word)};
        a.err  = we && wdata[5:0] > 37;
      end
      REG_SPY_DATA: begin
        if (!we) begin
          if (m_state != Frozen) begin
            a.err = 1;
          end else if (m_record >= 16 - m_count) begin
            a.data = record_word(m_records[m_record-(16-m_count)], m_word);
            a.what = $sformatf("spy record %0d word %0d", m_record, m_word);
            record_words++;
          end else begin
            a.data = '0;
            a.what = $sformatf("spy invalid record %0d word %0d", m_record, m_word);
            stale_reads++;
          end
        end
      end
      default: a.err = 1;
    endcase
    if (we || a.err) a.data = '0;
    if (we) a.mask = '0;
    return a;
  endfunction

  function automatic answer_t rate_answer(bit we, logic [15:0] addr);
    answer_t a;
    a.err  = 0;
    a.data = '0;
    a.mask = '1;
    a.what = $sformatf("rate %s %h", we ? "write" : "read", addr);
    if (addr < REG_RATE_PRE_ACCEPT) begin
      a.data = r_snap[(addr-REG_RATE_PRE)/4];
    end else begin
      case (addr)
        REG_RATE_PRE_ACCEPT: a.data = r_snap[16];
        REG_RATE_POST_ACCEPT: a.data = r_snap[17];
        REG_RATE_FLAGGED: a.data = r_snap[18];
        REG_RATE_INTERVAL: a.data = r_interval;
        REG_RATE_STATUS: a.data = r_status & 16'hFFFF;
        default: a.err = 1;
      endcase
    end
    if (we || a.err) a.data = '0;
    if (we) a.mask = '0;
    return a;
  endfunction

  // Capture of a released crossing
  function automatic bit spy_record(xing_t x);
    bit hit;
    if (m_state != Armed && m_state != Triggered) return 0;
    hit = (x.word[7:0] & m_mask) != 0 || (m_on_error && x.word[19:12] != 0)
        || (m_on_match && x.xid == m_match_xid) || m_force;
    m_records.push_back(x);
    if (m_records.size() > 16) void'(m_records.pop_front());
    m_count  = m_records.size();
    m_newest = x.xid;
    if (m_state == Armed && hit) begin
      m_force = 0;
      if (m_post == 0) begin
        m_state = Frozen;
        return 1;
      end
      m_state = Triggered;
      m_remaining = m_post;
    end else if (m_state == Triggered) begin
      m_remaining--;
      if (m_remaining == 0) begin
        m_state = Frozen;
        return 1;
      end
    end
    return 0;
  endfunction

  // One cycle of the reference, in this order: a SPY_CTRL command from the
  // cycle before and the release, a register write, the start of a soft reset
  function automatic void model_cycle();
    bit expect_frozen;
    bit expect_done;
    int pre_state;
    xing_t released;
    bit discarded_freeze;
    expect_frozen = 0;
    discarded_freeze = 0;
    expect_done = 0;
    pre_state = m_state;

    if (feat.valid) begin
      for (int u = 0; u < FEAT_UNITS; u++) begin
        m_feature[feat.ctx.xid][feat.beat*FEAT_UNITS+u] = feat.feature[u];
      end
    end

    if (spy_req.req) spy_expect.push_back(spy_answer(spy_req.we, spy_req.addr, spy_req.wdata));
    if (rate_req.req) rate_expect.push_back(rate_answer(rate_req.we, rate_req.addr));

    // A SPY_CTRL command takes effect in the cycle after its request. The
    // release of that cycle goes to the running capture first, and then to the
    // capture that an ARM starts.
    if (releases.valid) begin
      released.xid = releases.word[31:20];
      released.word = releases.word;
      released.gen = releases.gen;
      released.score = releases.score;
      released.out = releases.out;
      released.feature = m_feature[released.xid];
    end
    if (m_command == 3'b010 && m_state == Armed) m_force = 1;
    if (releases.valid && spy_record(released)) begin
      expect_frozen = 1;
      discarded_freeze = m_command == 3'b001;
      if (m_command == 3'b100) freeze_edges[1]++;
      if (m_running && !dp_rst_n) freeze_edges[2]++;
    end
    if (m_command == 3'b001) begin
      if (pre_state == Frozen && cyc - frozen_since > 40 * SLOT_CYCLES) long_frozen_rearms++;
      m_state = Armed;
      m_records.delete();
      m_count  = 0;
      m_newest = '0;
      m_force  = 0;
      if (releases.valid && spy_record(released)) expect_frozen = 1;
      if (discarded_freeze) freeze_edges[m_state==Armed?0 : 3]++;
    end
    if (m_command == 3'b100) m_state = Idle;
    m_command = '0;

    // Rate counters. A soft reset starts a new interval in its first cycle,
    // and the crossing released in that cycle is the first one counted.
    if (m_running && !dp_rst_n) begin
      r_elapsed = 0;
      foreach (r_live[k]) r_live[k] = 0;
    end

    if (releases.valid && (dp_rst_n || m_running) && r_interval != 0) begin
      bit flagged;
      flagged = releases.word[19:12] != 0;
      if (flagged) begin
        r_live[18]++;
      end else begin
        for (int b = 0; b < NUM_TRIG; b++) begin
          r_live[2*b] += releases.candidate[b];
          r_live[2*b+1] += releases.word[b];
        end
        r_live[16] += releases.candidate != 0;
        r_live[17] += releases.word[8];
      end
      if (r_elapsed == r_interval - 1) begin
        r_snap = r_live;
        foreach (r_live[k]) r_live[k] = 0;
        r_elapsed = 0;
        r_status++;
        expect_done = 1;
        intervals++;
      end else begin
        r_elapsed++;
      end
    end

    check(frozen === expect_frozen, $sformatf(
          "SPY_FROZEN strobe %b, expected %b", frozen, expect_frozen));
    check(rate_done === expect_done, $sformatf(
          "RATE_DONE strobe %b, expected %b", rate_done, expect_done));
    if (expect_frozen) begin
      freezes++;
      frozen_since = cyc;
    end

    // Register writes and address steps
    if (spy_req.req && spy_req.we) begin
      logic [31:0] d;
      d = spy_req.wdata;
      case (spy_req.addr)
        REG_SPY_CTRL: if ($countones(d[2:0]) <= 1) m_command = d[2:0];
        REG_SPY_TRIG: begin
          if (pre_state != Armed && pre_state != Triggered) begin
            m_mask = d[7:0];
            m_on_error = d[8];
            m_on_match = d[9];
            m_match_xid = d[27:16];
          end
        end
        REG_SPY_POST: begin
          if (pre_state != Armed && pre_state != Triggered) m_post = d[3:0];
        end
        REG_SPY_ADDR: begin
          if (d[5:0] <= 37) begin
            m_word   = d[5:0];
            m_record = d[11:8];
          end
        end
        default: ;
      endcase
    end
    if (spy_req.req && !spy_req.we && spy_req.addr == REG_SPY_DATA && pre_state == Frozen
        && m_word <= 37) begin
      if (m_word == 37) begin
        m_word   = 0;
        m_record = (m_record + 1) % 16;
      end else begin
        m_word++;
      end
    end
    if (rate_req.req && rate_req.we && rate_req.addr == REG_RATE_INTERVAL) begin
      r_interval = rate_req.wdata[23:0];
      r_elapsed  = 0;
      foreach (r_live[k]) r_live[k] = 0;
    end

    // Soft reset
    if (m_running && !dp_rst_n && (m_state == Armed || m_state == Triggered)) m_state = Idle;
    if (m_state == Idle) begin
      m_records.delete();
      m_count  = 0;
      m_newest = '0;
    end
    if (m_state != Armed) m_force = 0;
    m_running = dp_rst_n;
  endfunction

  function automatic void check_answer(string page, ref answer_t expect_q[$], input logic ack,
                                       input logic err, input logic [31:0] data);
    answer_t a;
    if (!(ack || err)) return;
    if (expect_q.size() == 0) begin
      check(0, $sformatf("%s answer without a request", page));
      return;
    end
    a = expect_q.pop_front();
    check(err === a.err, $sformatf("%s: err %b, expected %b", a.what, err, a.err));
    if (!a.err) begin
      check((data & a.mask) === (a.data & a.mask), $sformatf(
            "%s: data %h, expected %h (mask %h)", a.what, data, a.data, a.mask));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      check_answer("spy", spy_expect, spy_req.ack, spy_req.err, spy_req.rdata);
      check_answer("rate", rate_expect, rate_req.ack, rate_req.err, rate_req.rdata);
      if (rate_done) done_cycles.push_back(cyc);
      model_cycle();
    end
  end

  // Host accesses

  task automatic step();
    @(negedge clk);
    drive_cycle(cyc + 1);
  endtask

  task automatic run_cycles(int n);
    repeat (n) begin
      step();
      spy_req.req  = 1'b0;
      rate_req.req = 1'b0;
    end
  endtask

  task automatic access (bit spy, bit we, logic [15:0] addr, logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err);
    int waited;
    step();
    if (spy) begin
      spy_req.req   = 1'b1;
      spy_req.we    = we;
      spy_req.addr  = addr;
      spy_req.wdata = wdata;
    end else begin
      rate_req.req   = 1'b1;
      rate_req.we    = we;
      rate_req.addr  = addr;
      rate_req.wdata = wdata;
    end
    waited = 0;
    do begin
      step();
      spy_req.req  = 1'b0;
      rate_req.req = 1'b0;
      waited++;
      #0;
    end while (!(spy ? (spy_req.ack || spy_req.err) : (rate_req.ack || rate_req.err)) &&
               waited < 20);
    check(waited < 20, $sformatf("answer to %h within 20 cycles", addr));
    rdata = spy ? spy_req.rdata : rate_req.rdata;
    err   = spy ? spy_req.err : rate_req.err;
  endtask

  task automatic spy_write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    access (1, 1, addr, data, rdata, err);
  endtask

  task automatic spy_read(logic [15:0] addr, output logic [31:0] data);
    logic err;
    access (1, 0, addr, '0, data, err);
  endtask

  task automatic rate_write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    access (0, 1, addr, data, rdata, err);
  endtask

  task automatic rate_read(logic [15:0] addr);
    logic [31:0] rdata;
    logic err;
    access (0, 0, addr, '0, rdata, err);
  endtask

  // Full buffer readout
  task automatic read_all();
    logic [31:0] data;
    spy_write(REG_SPY_ADDR, {20'h0, 4'($urandom), 8'h00});
    repeat (SPY_RECORDS * SPY_WORDS) spy_read(REG_SPY_DATA, data);
  endtask

  task automatic wait_state(int state, int limit);
    int waited;
    waited = 0;
    while (m_state != state && waited < limit) begin
      run_cycles(1);
      waited++;
    end
  endtask

  task automatic wait_done(int count, int limit);
    int waited;
    waited = 0;
    while (done_cycles.size() < count && waited < limit) begin
      run_cycles(1);
      waited++;
    end
    check(done_cycles.size() >= count, $sformatf(
          "RATE_DONE %0d times within %0d cycles, expected %0d", done_cycles.size(), limit, count));
  endtask

  task automatic start_datapath(int new_latency);
    dp_rst_n = 1'b0;
    run_cycles(2);
    rel_at.delete();
    feat_at.delete();
    run_cycles(1);
    latency  = new_latency;
    dp_rst_n = 1'b1;
    seq_on   = 1'b1;
    seq_xid  = XID_W'($urandom);
    seq_next = cyc + 3;
  endtask

  task automatic random_rate();
    case ($urandom_range(
        5
    ))
      0: rate_write(REG_RATE_INTERVAL, $urandom_range(1, 9));
      1: rate_write(REG_RATE_INTERVAL, 0);
      2: rate_write(REG_RATE_STATUS, $urandom);
      default: rate_read(REG_RATE_PRE + 16'(4 * $urandom_range(23)));
    endcase
  endtask

  // Sequences

  task automatic directed_long_frozen(int post);
    logic [31:0] data;
    // Long freeze, then ARM with FORCE to record the crossings already in flight
    spy_write(REG_SPY_POST, post);
    spy_write(REG_SPY_TRIG, 32'h0);
    spy_write(REG_SPY_CTRL, 32'h1);
    spy_write(REG_SPY_CTRL, 32'h2);
    wait_state(Frozen, 40 * SLOT_CYCLES);
    check(m_state == Frozen, "forced trigger froze the buffer");
    run_cycles(45 * SLOT_CYCLES);
    read_all();
    spy_write(REG_SPY_CTRL, 32'h1);
    spy_write(REG_SPY_CTRL, 32'h2);
    wait_state(Frozen, 40 * SLOT_CYCLES);
    check(m_state == Frozen, "second forced trigger froze the buffer");
    read_all();
    spy_read(REG_SPY_STATUS, data);
  endtask

  // Next release, or next trigger
  function automatic int next_release(int c, bit with_trigger);
    foreach (rel_at[r]) begin
      if (r > c && (!with_trigger || rel_at[r].word[NUM_TRIG-1:0] != '0)) return r;
    end
    return -1;
  endfunction

  // An ARM (0), a STOP (1) or a soft reset (2) that takes effect in the
  // release cycle in which the buffer freezes, and an ARM (3) whose new
  // capture triggers on that same crossing
  task automatic directed_freeze_edge(int kind);
    int release_cycle;
    spy_write(REG_SPY_CTRL, 32'h4);
    spy_write(REG_SPY_POST, kind == 3 ? 0 : 2);
    spy_write(REG_SPY_TRIG, kind == 3 ? 32'hFF : 32'h0);
    if (kind == 3) begin
      // Arm a few cycles ahead of a crossing with a trigger bit, so that the
      // first capture freezes on it and not before
      while (next_release(driven_cycle, 1) - driven_cycle < 8) run_cycles(1);
      spy_write(REG_SPY_CTRL, 32'h1);
      release_cycle = next_release(driven_cycle + 1, 1);
    end else begin
      spy_write(REG_SPY_CTRL, 32'h1);
      spy_write(REG_SPY_CTRL, 32'h2);
      wait_state(Triggered, 40 * SLOT_CYCLES);
      while (m_state == Triggered && m_remaining > 1) run_cycles(1);
      release_cycle = next_release(driven_cycle + 1, 0);
    end
    check(release_cycle > driven_cycle + 1, $sformatf("freeze edge %0d has a release to meet", kind
          ));
    while (driven_cycle < release_cycle - 2) run_cycles(1);

    // A request goes out in the cycle after the one driven last
    case (kind)
      0, 3: spy_write(REG_SPY_CTRL, 32'h1);
      1: spy_write(REG_SPY_CTRL, 32'h4);
      default: begin
        run_cycles(2);
        dp_rst_n = 1'b0;
        start_datapath(latency);
      end
    endcase
    run_cycles(2);

    case (kind)
      0: check(m_state == Armed && m_count == 1, "ARM in the freeze cycle records that crossing");
      1: check(m_state == Idle, "STOP in the freeze cycle leaves the buffer idle");
      2: check(m_state == Frozen, "soft reset in the freeze cycle keeps the buffer frozen");
      default: check(m_state == Frozen && m_count == 1, "ARM in the freeze cycle triggers on it");
    endcase
    if (m_state == Frozen) read_all();
  endtask

  task automatic random_ops(int count);
    logic [31:0] data;
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          15
      ))
        0, 1: spy_write(REG_SPY_CTRL, $urandom_range(5) == 0 ? 32'($urandom_range(3, 7)) : 32'h1);
        2: spy_write(REG_SPY_CTRL, 32'h2);
        3: spy_write(REG_SPY_CTRL, $urandom_range(9) == 0 ? 32'h4 : 32'h0);
        4:
        spy_write(REG_SPY_TRIG, {
                  4'h0,
                  seq_xid + 12'($urandom_range(30)),
                  6'h0,
                  1'($urandom),
                  1'($urandom),
                  8'($urandom_range(3) == 0 ? $urandom : 0)
                  });
        5: spy_write(REG_SPY_POST, $urandom_range(15));
        6: spy_read(REG_SPY_STATUS, data);
        7: spy_read(REG_SPY_CTRL, data);
        8: spy_write(REG_SPY_ADDR, {20'h0, 4'($urandom), 2'b00, 6'($urandom_range(39))});
        9, 10: repeat ($urandom_range(1, 80)) spy_read(REG_SPY_DATA, data);
        11: if (m_state == Frozen) read_all();
        12: random_rate();
        13: spy_read(16'h0400 + 16'(4 * $urandom_range(63)), data);
        default: run_cycles($urandom_range(1, 200));
      endcase
    end
  endtask

  // Interval restarts, checked against counts written out by hand. Count k is
  // PRE[k/2] for even k below 16 and POST[k/2] for odd k, then PRE_ACCEPT,
  // POST_ACCEPT and FLAGGED.

  typedef int counts_t[NumCounts];

  localparam counts_t CountsP = '{1, 1, 1, 0, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0};
  localparam counts_t CountsF = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1};
  localparam counts_t CountsPQ = '{2, 1, 1, 0, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 2, 2, 0};
  localparam counts_t CountsFQ = '{1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1};

  function automatic xing_t fixed_crossing(
      logic [NUM_TRIG-1:0] trig, logic [NUM_TRIG-1:0] candidate, logic [FLAG_W-1:0] flags);
    xing_t x;
    x = new_crossing(seq_xid);
    seq_xid = seq_xid + 1'b1;
    x.word = {x.xid, flags, 2'b00, 1'b0, trig != '0, trig};
    x.candidate = candidate;
    return x;
  endfunction

  function automatic xing_t crossing_p();
    return fixed_crossing(8'h05, 8'h07, '0);
  endfunction

  function automatic xing_t crossing_q();
    return fixed_crossing(8'h80, 8'h81, '0);
  endfunction

  function automatic xing_t crossing_f();
    return fixed_crossing('0, '0, FLAG_W'(1 << FLAG_LINK));
  endfunction

  task automatic run_until(int c);
    while (driven < c) run_cycles(1);
  endtask

  task automatic expect_done_at(int first, int second, string what);
    int wanted[$];
    string seen;
    bit same;
    if (first >= 0) wanted.push_back(first);
    if (second >= 0) wanted.push_back(second);
    same = done_cycles.size() == wanted.size();
    seen = "";
    foreach (done_cycles[i]) begin
      seen = {seen, $sformatf(" %0d", done_cycles[i])};
      if (i < wanted.size() && done_cycles[i] != wanted[i]) same = 0;
    end
    check(same, $sformatf("%s: RATE_DONE in cycles%s, expected %0d %0d", what, seen, first, second
          ));
    done_cycles.delete();
  endtask

  task automatic expect_snapshot(counts_t counts, int status, string what);
    logic [31:0] data;
    logic err;
    for (int k = 0; k < NumCounts; k++) begin
      logic [15:0] addr;
      addr = k < 16 ? REG_RATE_PRE + 16'(4 * k) : REG_RATE_PRE_ACCEPT + 16'(4 * (k - 16));
      access (0, 0, addr, '0, data, err);
      check(!err && data == 32'(counts[k]), $sformatf(
            "%s: count %0d is %0d, expected %0d", what, k, data, counts[k]));
    end
    access (0, 0, REG_RATE_STATUS, '0, data, err);
    check(!err && data == 32'(status & 16'hFFFF), $sformatf(
          "%s: RATE_STATUS %0d, expected %0d", what, data, status));
  endtask

  // Broadcast the features ahead of every release, because the spy checker expects them
  task automatic announce(xing_t x);
    beat_t b;
    for (int beat = 0; beat < FEAT_BEATS; beat++) begin
      b.xid  = x.xid;
      b.beat = 1'(beat);
      for (int u = 0; u < FEAT_UNITS; u++) b.feature[u] = x.feature[beat*FEAT_UNITS+u];
      feat_at[driven+1+beat] = b;
    end
    run_cycles(FEAT_BEATS);
  endtask

  // Cycle A + 1 of a write accepted in A is the cycle in which the request
  // reaches the unit, and A + 2 is the first cycle of a soft reset.
  task automatic directed_restarts();
    logic [31:0] data;
    logic err;
    xing_t f, p, q;
    int status;
    int c;

    // Quiet datapath, spy buffer stopped
    seq_on = 0;
    run_cycles(latency + 20);
    spy_write(REG_SPY_CTRL, 32'h4);
    access (0, 0, REG_RATE_STATUS, '0, data, err);
    status = data;

    // Soft reset held for four cycles, N = 2. Q in A + 1 ends the old
    // interval, P in A + 2 opens the new one and Q after the reset ends it.
    rate_write(REG_RATE_INTERVAL, 2);
    f = crossing_f();
    q = crossing_q();
    p = crossing_p();
    announce(f);
    announce(q);
    announce(p);
    done_cycles.delete();
    c = driven;
    rel_at[c+3] = f;
    rel_at[c+6] = q;
    rel_at[c+7] = p;
    run_until(c + 7);
    dp_rst_n = 1'b0;
    run_cycles(4);
    dp_rst_n = 1'b1;
    expect_done_at(c + 6, -1, "held soft reset, old interval");
    expect_snapshot(CountsFQ, status + 1, "held soft reset, old interval");
    q = crossing_q();
    announce(q);
    c = driven;
    rel_at[c+4] = q;
    run_until(c + 8);
    expect_done_at(c + 4, -1, "held soft reset, new interval");
    expect_snapshot(CountsPQ, status + 2, "held soft reset, new interval");

    // One-cycle reset as for RELOCK, N = 1. Both releases end an interval.
    rate_write(REG_RATE_INTERVAL, 1);
    q = crossing_q();
    p = crossing_p();
    announce(q);
    announce(p);
    done_cycles.delete();
    c = driven;
    rel_at[c+3] = q;
    rel_at[c+4] = p;
    run_until(c + 4);
    dp_rst_n = 1'b0;
    run_cycles(1);
    dp_rst_n = 1'b1;
    run_cycles(4);
    expect_done_at(c + 3, c + 4, "one-cycle reset, N = 1");
    expect_snapshot(CountsP, status + 4, "one-cycle reset, N = 1");

    // RATE_INTERVAL write from N = 1 to N = 2. F in A + 1 ends the old
    // interval of one, P in A + 2 opens the new one and Q ends it.
    f = crossing_f();
    p = crossing_p();
    announce(f);
    announce(p);
    c = driven;
    rel_at[c+1] = f;
    rel_at[c+2] = p;
    rate_write(REG_RATE_INTERVAL, 2);
    expect_snapshot(CountsF, status + 5, "interval write, old interval");
    q = crossing_q();
    announce(q);
    rel_at[driven+3] = q;
    run_cycles(6);
    expect_done_at(c + 1, driven - 3, "interval write to N = 2");
    expect_snapshot(CountsPQ, status + 6, "interval write, new interval");

    // RATE_INTERVAL write from N = 2 to N = 1. Q in A + 1 is dropped with
    // the old interval, P in A + 2 ends an interval of one.
    q = crossing_q();
    p = crossing_p();
    announce(q);
    announce(p);
    c = driven;
    rel_at[c+1] = q;
    rel_at[c+2] = p;
    rate_write(REG_RATE_INTERVAL, 1);
    run_until(c + 6);
    expect_done_at(c + 2, -1, "interval write to N = 1");
    expect_snapshot(CountsP, status + 7, "interval write to N = 1");

    seq_on   = 1;
    seq_next = driven + 3;
  endtask

  // RATE_STATUS is 16 bits wide and wraps. With N = 1 every crossing ends an
  // interval, so the wrap comes after at most 65,536 crossings.
  task automatic directed_status_wrap();
    logic [31:0] data;
    logic err;
    int start;
    int to_wrap;
    int first;
    int released;

    // Quiet datapath, spy buffer stopped
    seq_on = 0;
    run_cycles(latency + 20);
    spy_write(REG_SPY_CTRL, 32'h4);
    rate_write(REG_RATE_INTERVAL, 1);
    access (0, 0, REG_RATE_STATUS, '0, data, err);
    start   = data;
    to_wrap = 65536 - start;
    done_cycles.delete();
    first = driven;

    // Read just before and just after the wrap, each between two releases
    seq_on = 1;
    seq_next = driven + 3;
    wait_done(to_wrap - 1, (to_wrap + 4) * SLOT_CYCLES + latency);
    access (0, 0, REG_RATE_STATUS, '0, data, err);
    check(!err && data == 32'hFFFF, $sformatf("RATE_STATUS %0d before the wrap", data));
    wait_done(to_wrap, 4 * SLOT_CYCLES);
    access (0, 0, REG_RATE_STATUS, '0, data, err);
    check(!err && data == 0, $sformatf("RATE_STATUS %0d after the wrap", data));

    // A few more intervals, then every release must have raised RATE_DONE once
    wait_done(to_wrap + 3, 6 * SLOT_CYCLES);
    seq_on = 0;
    run_cycles(latency + 20);
    released = 0;
    foreach (rel_at[c]) if (c > first && c <= driven) released++;
    check(done_cycles.size() == released, $sformatf(
          "RATE_DONE raised %0d times for %0d releases", done_cycles.size(), released));
    access (0, 0, REG_RATE_STATUS, '0, data, err);
    check(!err && data == 32'(released - to_wrap), $sformatf(
          "RATE_STATUS %0d after the wrap, expected %0d", data, released - to_wrap));
    $display("status wrap: RATE_STATUS from %0d through 0 to %0d, %0d intervals", start, data,
             released);
    done_cycles.delete();

    seq_on   = 1;
    seq_next = driven + 3;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    freezes = 0;
    record_words = 0;
    stale_reads = 0;
    intervals = 0;
    long_frozen_rearms = 0;
    frozen_since = 0;
    foreach (freeze_edges[k]) freeze_edges[k] = 0;
    cyc = 0;
    seq_on = 0;
    p_flag = 10;
    latency = 176;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    spy_req.req = 1'b0;
    rate_req.req = 1'b0;
    spy_req.we = 1'b0;
    rate_req.we = 1'b0;
    spy_req.addr = '0;
    rate_req.addr = '0;
    spy_req.wdata = '0;
    rate_req.wdata = '0;
    feat.valid = 1'b0;
    releases.valid = 1'b0;
    run_cycles(4);
    rst_n = 1'b1;
    run_cycles(2);

    // Nothing readable before a freeze
    begin
      logic [31:0] data;
      spy_read(REG_SPY_DATA, data);
      spy_read(REG_SPY_STATUS, data);
    end

    // Long freeze at the longest latency
    start_datapath(L_MAX);
    rate_write(REG_RATE_INTERVAL, 7);
    run_cycles(200);
    directed_long_frozen(15);
    directed_long_frozen(0);

    // Random operations
    for (int k = 0; k < 5; k++) begin
      int lat_list[5] = '{L_MAX, L_MIN, 120, 97, L_MAX};
      start_datapath(lat_list[k]);
      random_ops(150);
      if (m_state == Frozen) directed_long_frozen($urandom_range(15));
    end

    // Commands at a freeze
    for (int kind = 0; kind < 4; kind++) directed_freeze_edge(kind);

    // Soft reset while frozen
    spy_write(REG_SPY_POST, 3);
    spy_write(REG_SPY_CTRL, 32'h1);
    spy_write(REG_SPY_CTRL, 32'h2);
    wait_state(Frozen, 40 * SLOT_CYCLES);
    start_datapath(L_MIN);
    run_cycles(300);
    check(m_state == Frozen, "frozen across a soft reset");
    read_all();

    // Soft reset while armed
    spy_write(REG_SPY_TRIG, 32'h0);
    spy_write(REG_SPY_CTRL, 32'h1);
    run_cycles(100);
    start_datapath(L_MAX);
    run_cycles(50);
    check(m_state == Idle, "armed buffer idle after a soft reset");

    directed_restarts();
    directed_status_wrap();

    seq_on = 0;
    run_cycles(L_MAX + 20);

    check(spy_expect.size() == 0 && rate_expect.size() == 0, "every request answered");
    $display(
        "coverage: %0d freezes, %0d record words, %0d invalid-record reads, %0d intervals, %0d re-arms after a long freeze",
        freezes, record_words, stale_reads, intervals, long_frozen_rearms);
    check(freezes >= 10, "at least 10 freezes");
    check(record_words >= 5000, "at least 5000 record words compared");
    check(intervals >= 50, "at least 50 rate intervals");
    check(long_frozen_rearms >= 2, "re-arms after a long freeze");
    $display("freeze edges: %0d ARM, %0d STOP, %0d soft reset, %0d ARM triggered on the crossing",
             freeze_edges[0], freeze_edges[1], freeze_edges[2], freeze_edges[3]);
    foreach (freeze_edges[k]) check(freeze_edges[k] >= 1, $sformatf("freeze edge %0d reached", k));
    $display("mon: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule


