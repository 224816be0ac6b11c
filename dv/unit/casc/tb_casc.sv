// Cascade part of the score accumulator against a reference model
module tb_casc;
  import ashl_pkg::*;

  localparam int unsigned OwnAt = 37;
  localparam int unsigned EsumAt = 35;
  localparam int unsigned DeadlineAt = 39;
  localparam int unsigned ScoreAfterDeadline = 3;
  localparam logic [FLAG_W-1:0] UpstreamFlags = 8'h0F;

  typedef struct {
    logic [XID_W-1:0]                   xid;
    bit                                 bank;
    logic [FLAG_W-1:0]                  flags;
    bit                                 sbe;
    bit                                 base_dbe;
    logic [GEN_W-1:0]                   gen;
    logic [NUM_CLASSES-1:0][XSUM_W-1:0] exact_sum;
  } own_t;

  typedef struct {
    logic [XID_W-1:0]                   xid;
    logic [FLAG_W-1:0]                  flags;
    logic [GEN_W-1:0]                   gen;
    logic [NUM_CLASSES-1:0][XSUM_W-1:0] exact_sum;
  } word_t;

  typedef struct {
    logic [XID_W-1:0]                    xid;
    bit                                  bank;
    logic [FLAG_W-1:0]                   flags;
    bit                                  sbe;
    logic [GEN_W-1:0]                    gen;
    logic [NUM_CLASSES-1:0][SCORE_W-1:0] score;
    logic [NUM_CLASSES-1:0][XSUM_W-1:0]  exact_sum;
  } result_t;

  // Clock and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                        rst_n;
  logic                                        dp_rst_n;
  logic                                        seq_locked;
  logic                                        marker;
  logic          [      XID_W-1:0]             marker_xid;
  logic                                        ignore;
  logic          [            3:0]             wait_cycles;
  logic                                        esum_valid;
  crossing_ctx_t                               esum_ctx;
  logic                                        base_dbe;
  logic          [      GEN_W-1:0]             gen;
  logic                                        own_valid;
  crossing_ctx_t                               own_ctx;
  logic          [      GEN_W-1:0]             own_gen;
  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] own_xsum;
  logic                                        in_valid;
  logic          [     CASC_W-1:0]             in_data;
  logic                                        out_valid;
  logic          [     CASC_W-1:0]             out_data;

  ashl_score_if score ();

  ashl_score_casc u_dut (
      .clk_i           (clk),
      .dp_rst_ni       (dp_rst_n),
      .seq_locked_i    (seq_locked),
      .marker_i        (marker),
      .marker_xid_i    (marker_xid),
      .ignore_i        (ignore),
      .wait_i          (wait_cycles),
      .esum_valid_i    (esum_valid),
      .esum_ctx_i      (esum_ctx),
      .base_dbe_i      (base_dbe),
      .gen_i           (gen),
      .own_valid_i     (own_valid),
      .own_ctx_i       (own_ctx),
      .own_gen_i       (own_gen),
      .own_xsum_i      (own_xsum),
      .casc_in_valid_i (in_valid),
      .casc_in_data_i  (in_data),
      .casc_out_valid_o(out_valid),
      .casc_out_data_o (out_data),
      .score           (score)
  );

  // Cascade build registers
  bit regs_done;
  int regs_passed;
  int regs_failed;

  tb_casc_regs u_regs_tb (
      .clk_i   (clk),
      .done_o  (regs_done),
      .passed_o(regs_passed),
      .failed_o(regs_failed)
  );

  // Testbench state
  int                   cyc;
  int                   passed;
  int                   failed;

  // Run settings
  int                   rx_offset;
  int                   run_wait;
  bit                   run_ignore;
  int                   partner_mode;
  int                   partner_delay;
  int                   p_word;
  int                   p_junk;
  int                   p_bad_gen;
  int                   p_flag;

  // Reference sequencer
  bit                   ref_locked;
  int                   lock_cycle;
  logic    [ XID_W-1:0] lock_xid;
  int                   marker_next;
  logic    [ XID_W-1:0] marker_id;
  bit                   markers_on;
  bit                   locked_next;
  logic                 dp_rst_cmd;

  // Reference partner input
  int                   asm_state;
  word_t                asm_word;
  word_t                kept          [int];
  own_t                 owns          [int];

  // Expected outputs by cycle
  logic    [CASC_W-1:0] beat_at       [int];
  result_t              result_at     [int];
  own_t                 esum_at       [int];
  own_t                 own_at        [int];

  // Partner beats waiting to go out
  logic    [  CASC_W:0] send_queue    [$];

  // Counts for the directed checks
  int                   taken_count;
  int                   missing_count;
  int                   result_count;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cyc, what);
    end
  endfunction

  function automatic logic [XSUM_W-1:0] random_sum();
    int pick = $urandom_range(99);
    if (pick < 60) return XSUM_W'($signed($urandom_range(80000)) - 40000);
    if (pick < 80) return XSUM_W'($signed($urandom_range(1 << 23)) - (1 << 22));
    if (pick < 90) return XSUM_W'($signed($urandom_range(100)) + 32700);
    return XSUM_W'($urandom);
  endfunction

  // Crossing deadlines
  function automatic int deadline_of(int k);
    return lock_cycle + SLOT_CYCLES * k + rx_offset + 10 + DeadlineAt + run_wait;
  endfunction

  function automatic int first_due(int c);
    int first = deadline_of(0);
    if (c <= first) return 0;
    return (c - first + SLOT_CYCLES - 1) / SLOT_CYCLES;
  endfunction

  function automatic logic [SCORE_W-1:0] saturate(longint value);
    if (value > 32767) return SCORE_W'(32767);
    if (value < -32768) return SCORE_W'(-32768);
    return SCORE_W'(value);
  endfunction

  function automatic logic [XSUM_W-1:0] clamp(longint value);
    if (value > (1 << (XSUM_W - 1)) - 1) return XSUM_W'((1 << (XSUM_W - 1)) - 1);
    if (value < -(1 << (XSUM_W - 1))) return XSUM_W'(-(1 << (XSUM_W - 1)));
    return XSUM_W'(value);
  endfunction

  // Own crossing k, made up when first needed so that partner words can copy it
  function automatic own_t own_of(int k);
    own_t own;
    if (owns.exists(k)) return owns[k];
    own.xid = lock_xid + XID_W'(k);
    own.bank = 1'($urandom_range(1));
    own.flags = ($urandom_range(99) < 10) ? FLAG_W'($urandom) & UpstreamFlags : '0;
    own.sbe = ($urandom_range(99) < 5);
    own.base_dbe = ($urandom_range(99) < 4);
    own.gen = own.bank ? 16'hB0B1 : 16'hA0A0;
    for (int c = 0; c < NUM_CLASSES; c++) own.exact_sum[c] = random_sum();
    owns[k] = own;
    return own;
  endfunction

  // Partner words
  function automatic word_t partner_word(int k);
    word_t word;
    own_t  own = own_of(k);
    word.xid   = own.xid;
    word.gen   = ($urandom_range(99) < p_bad_gen) ? GEN_W'($urandom) : own.gen;
    word.flags = ($urandom_range(99) < p_flag) ? FLAG_W'(1 << $urandom_range(7)) : '0;
    for (int c = 0; c < NUM_CLASSES; c++) word.exact_sum[c] = random_sum();
    return word;
  endfunction

  function automatic void queue_word(word_t word);
    logic [CASC_W-1:0] beat;
    beat = '0;
    beat[XID_W-1:0] = word.xid;
    beat[CASC_FLAGS_LSB+:FLAG_W] = word.flags;
    beat[CASC_GEN_LSB+:GEN_W] = word.gen;
    send_queue.push_back({1'b1, beat});
    for (int b = 1; b < CASC_BEATS; b++) begin
      beat = '0;
      beat[CASC_BEAT_LSB+:2] = 2'(b);
      beat[XSUM_W-1:0] = word.exact_sum[2*b-2];
      beat[2*XSUM_W-1:XSUM_W] = word.exact_sum[2*b-1];
      send_queue.push_back({1'b1, beat});
    end
  endfunction

  // Broken beat sequences
  function automatic void queue_junk(word_t word);
    int kind = $urandom_range(4);
    queue_word(word);
    case (kind)
      0: send_queue.insert(send_queue.size() - 1, {1'b0, 64'(0)});
      1: send_queue.insert(send_queue.size() - 1, send_queue[send_queue.size()-2]);
      2: void'(send_queue.pop_back());
      3: send_queue[send_queue.size()-1][CASC_BEAT_LSB+:2] = 2'd3;
      default: begin
        void'(send_queue.pop_back());
        void'(send_queue.pop_back());
        send_queue[send_queue.size()-1][CASC_BEAT_LSB+:2] = 2'($urandom_range(1, 2));
      end
    endcase
  endfunction

  // Reference step
  function automatic void reference_step(int c);
    bit take;
    logic [1:0] beat;
    if (!dp_rst_n) begin
      ref_locked = 1'b0;
      asm_state  = 0;
      kept.delete();
      return;
    end
    if (!ref_locked && marker) begin
      ref_locked = 1'b1;
      lock_cycle = c;
      lock_xid   = marker_xid;
      owns.delete();
    end

    // Word assembly
    take = in_valid && ref_locked;
    beat = in_data[CASC_BEAT_LSB+:2];
    if (take && beat == 2'd0) begin
      asm_state = 1;
      asm_word.xid = in_data[XID_W-1:0];
      asm_word.flags = in_data[CASC_FLAGS_LSB+:FLAG_W];
      asm_word.gen = in_data[CASC_GEN_LSB+:GEN_W];
    end else if (take && beat == 2'd1 && asm_state == 1) begin
      asm_state = 2;
      asm_word.exact_sum[0] = in_data[XSUM_W-1:0];
      asm_word.exact_sum[1] = in_data[2*XSUM_W-1:XSUM_W];
    end else if (take && beat == 2'd2 && asm_state == 2) begin
      int first;
      asm_state = 0;
      asm_word.exact_sum[2] = in_data[XSUM_W-1:0];
      asm_word.exact_sum[3] = in_data[2*XSUM_W-1:XSUM_W];
      first = first_due(c);
      for (int k = first; k < first + CASC_KEEP; k++) begin
        if (asm_word.xid == lock_xid + XID_W'(k)) kept[k] = asm_word;
      end
    end else begin
      asm_state = 0;
    end

    // Deadline of a crossing in this cycle
    if (ref_locked && c >= deadline_of(0) && (c - deadline_of(0)) % SLOT_CYCLES == 0) begin
      int k = (c - deadline_of(0)) / SLOT_CYCLES;
      own_t own = own_of(k);
      result_t result;
      bit present = kept.exists(k);
      bit use_partner = present && !run_ignore;
      bit casc_error;
      word_t word;
      if (present) word = kept[k];
      kept.delete(k);
      casc_error = !run_ignore
          && (!present || word.gen != own.gen || (word.flags & CASC_SENT_FLAGS) != '0);
      result.xid = own.xid;
      result.bank = own.bank;
      result.sbe = own.sbe;
      result.gen = own.gen;
      result.flags = own.flags | (own.base_dbe ? FLAG_W'(1 << FLAG_MODEL) : '0)
          | (use_partner ? word.flags & CASC_SENT_FLAGS : '0) | (casc_error ? FLAG_W'(1 << FLAG_CASCADE) : '0);
      for (int cl = 0; cl < NUM_CLASSES; cl++) begin
        longint total = longint'($signed(own.exact_sum[cl]));
        if (use_partner) total += longint'($signed(word.exact_sum[cl]));
        result.score[cl] = saturate(total);
        result.exact_sum[cl] = clamp(total);
      end
      result_at[c+ScoreAfterDeadline] = result;
      taken_count += present;
      missing_count += !present;
    end
  endfunction

  // Own crossings of the slots since the lock, with sums at T0 + 35 and
  // T0 + 37 and partial-score beats at T0 + 37 to T0 + 39
  function automatic void plan_crossing(int k);
    own_t own = own_of(k);
    int t0 = lock_cycle + SLOT_CYCLES * k + rx_offset + 10;
    logic [CASC_W-1:0] beat;
    esum_at[t0+EsumAt] = own;
    own_at[t0+OwnAt] = own;
    beat = '0;
    beat[XID_W-1:0] = own.xid;
    beat[CASC_FLAGS_LSB+:FLAG_W] = own.flags | (own.base_dbe ? FLAG_W'(1 << FLAG_MODEL) : '0);
    beat[CASC_GEN_LSB+:GEN_W] = own.gen;
    beat_at[t0+OwnAt] = beat;
    for (int b = 1; b < CASC_BEATS; b++) begin
      beat = '0;
      beat[CASC_BEAT_LSB+:2] = 2'(b);
      beat[XSUM_W-1:0] = own.exact_sum[2*b-2];
      beat[2*XSUM_W-1:XSUM_W] = own.exact_sum[2*b-1];
      beat_at[t0+OwnAt+b] = beat;
    end
  endfunction

  // Output comparison
  function automatic void check_outputs(int c);
    if (beat_at.exists(c)) begin
      check(out_valid === 1'b1 && out_data === beat_at[c], $sformatf(
            "partial-score beat %h, expected %h", out_data, beat_at[c]));
      beat_at.delete(c);
    end else begin
      check(out_valid === 1'b0, "partial-score beat without a crossing");
    end
    if (result_at.exists(c)) begin
      result_t r = result_at[c];
      check(score.valid === 1'b1, $sformatf("no scores for crossing %0h", r.xid));
      check(
          score.ctx.xid === r.xid && score.ctx.bank === r.bank && score.ctx.sbe === r.sbe
            && score.gen === r.gen,
          $sformatf("context of crossing %0h", r.xid));
      check(score.ctx.flags === r.flags, $sformatf(
            "flags %h of crossing %0h, expected %h", score.ctx.flags, r.xid, r.flags));
      check(score.score === r.score && score.exact_sum === r.exact_sum, $sformatf(
            "scores of crossing %0h: %h, expected %h", r.xid, score.score, r.score));
      result_at.delete(c);
      result_count++;
    end else begin
      check(score.valid === 1'b0, "scores without a deadline");
    end
  endfunction

  // Inputs for the next cycle
  function automatic void drive(int c);
    logic [CASC_W:0] beat;
    marker = 1'b0;
    marker_xid = XID_W'($urandom);
    if (markers_on && c == marker_next) begin
      marker = 1'b1;
      marker_xid = marker_id;
      marker_next += SLOT_CYCLES;
      marker_id++;
    end

    esum_valid = esum_at.exists(c);
    esum_ctx = '0;
    base_dbe = 1'b0;
    gen = GEN_W'($urandom);
    if (esum_valid) begin
      esum_ctx.xid = esum_at[c].xid;
      esum_ctx.bank = esum_at[c].bank;
      esum_ctx.flags = esum_at[c].flags;
      esum_ctx.sbe = esum_at[c].sbe;
      base_dbe = esum_at[c].base_dbe;
      gen = esum_at[c].gen;
      esum_at.delete(c);
    end
    own_valid = own_at.exists(c);
    own_ctx   = '0;
    own_gen   = GEN_W'($urandom);
    own_xsum  = '0;
    if (own_valid) begin
      own_ctx.xid = own_at[c].xid;
      own_ctx.bank = own_at[c].bank;
      own_ctx.flags = own_at[c].flags | (own_at[c].base_dbe ? FLAG_W'(1 << FLAG_MODEL) : '0);
      own_ctx.sbe = own_at[c].sbe;
      own_gen = own_at[c].gen;
      own_xsum = own_at[c].exact_sum;
      own_at.delete(c);
    end

    // Partner beats
    if (ref_locked && partner_mode == 0) begin
      int k = c - (lock_cycle + rx_offset + 10 + OwnAt + partner_delay);
      if (k >= 0 && k % SLOT_CYCLES == 0) queue_word(partner_word(k / SLOT_CYCLES));
    end else if (ref_locked && send_queue.size() == 0 && $urandom_range(99) < p_word) begin
      int k = first_due(c) + $urandom_range(6) - 2;
      word_t word = partner_word(k < 0 ? 0 : k);
      if (k < 0) word.xid = lock_xid + XID_W'(k);
      if ($urandom_range(99) < 5) word.xid = XID_W'($urandom);
      if ($urandom_range(99) < p_junk) queue_junk(word);
      else queue_word(word);
    end
    beat = send_queue.size() > 0 ? send_queue.pop_front() : {1'b0, CASC_W'($urandom)};
    in_valid = beat[CASC_W];
    in_data = beat[CASC_W-1:0];
  endfunction

  // A reset drops every crossing in flight and whatever it would still emit
  function automatic void drop_after(int c);
    foreach (esum_at[t]) if (t > c) esum_at.delete(t);
    foreach (own_at[t]) if (t > c) own_at.delete(t);
    foreach (beat_at[t]) if (t > c) beat_at.delete(t);
    foreach (result_at[t]) if (t > c) result_at.delete(t);
  endfunction

  // Inputs go in mid-cycle, once the outputs of the cycle are stable
  task automatic next_cycle();
    @(negedge clk);
    check_outputs(cyc);
    dp_rst_n   = dp_rst_cmd;
    seq_locked = locked_next;
    drive(cyc);
    reference_step(cyc);
    locked_next = ref_locked && dp_rst_n;
    if (!dp_rst_n) begin
      drop_after(cyc);
    end else if (ref_locked) begin
      int t0_next = lock_cycle + rx_offset + 10;
      int k = cyc + 1 - t0_next - EsumAt;
      if (k >= 0 && k % SLOT_CYCLES == 0) plan_crossing(k / SLOT_CYCLES);
    end
    cyc++;
  endtask

  // One configuration run
  task automatic run(int crossings, int mode, int delay, int wait_value, bit ignore_value,
                     int reset_after = -1);
    dp_rst_cmd = 1'b0;
    markers_on = 1'b0;
    send_queue.delete();
    repeat (3) next_cycle();
    esum_at.delete();
    own_at.delete();
    beat_at.delete();
    result_at.delete();
    partner_mode = mode;
    partner_delay = delay;
    run_wait = wait_value;
    run_ignore = ignore_value;
    rx_offset = $urandom_range(RX_OFFSET_MIN, RX_OFFSET_MAX);
    wait_cycles = 4'(wait_value);
    ignore = ignore_value;
    marker_next = cyc + 2 + $urandom_range(3);
    marker_id = XID_W'($urandom);
    markers_on = 1'b1;
    // Partner beats before the lock are dropped, and a word that starts in
    // the marker's cycle counts
    if (mode != 0) begin
      word_t early;
      repeat ($urandom_range(5)) send_queue.push_back({1'b0, CASC_W'(0)});
      early.xid = marker_id;
      early.flags = '0;
      early.gen = 16'hA0A0;
      early.exact_sum = '0;
      queue_word(early);
    end
    for (int i = 0; i < crossings * SLOT_CYCLES; i++) begin
      dp_rst_cmd = (i != reset_after);
      next_cycle();
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cyc = 0;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    dp_rst_cmd = 1'b0;
    locked_next = 1'b0;
    seq_locked = 1'b0;
    marker = 1'b0;
    marker_xid = '0;
    ignore = 1'b0;
    wait_cycles = '0;
    esum_valid = 1'b0;
    esum_ctx = '0;
    base_dbe = 1'b0;
    gen = '0;
    own_valid = 1'b0;
    own_ctx = '0;
    own_gen = '0;
    own_xsum = '0;
    in_valid = 1'b0;
    in_data = '0;
    p_word = 20;
    p_junk = 15;
    p_bad_gen = 5;
    p_flag = 5;
    markers_on = 1'b0;
    ref_locked = 1'b0;
    lock_cycle = 0;
    lock_xid = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // A partner d cycles away is on time exactly when d <= W
    for (int w = 0; w <= int'(CASC_WAIT_MAX); w += 5) begin
      for (int d = w - 1; d <= w + 1; d++) begin
        if (d < 0) continue;
        p_bad_gen = 0;
        p_flag = 0;
        taken_count = 0;
        missing_count = 0;
        run(60, 0, d, w, 1'b0);
        check(d <= w ? missing_count == 0 && taken_count > 20 : taken_count == 0, $sformatf(
              "W %0d, partner %0d cycles away: %0d taken, %0d missing",
              w,
              d,
              taken_count,
              missing_count
              ));
      end
    end

    // Flagged partner, other generation, IGNORE
    p_bad_gen = 30;
    p_flag = 30;
    run(60, 0, 2, 2, 1'b0);
    run(60, 0, 9, 2, 1'b1);

    // Random partner words
    p_bad_gen = 5;
    p_flag = 5;
    for (int r = 0; r < 24; r++) begin
      p_word = 10 + 5 * (r % 6);
      p_junk = (r % 3) * 15;
      run(120, 1, 0, r % 16, r % 7 == 6, (r % 4 == 3) ? 300 + 37 * r : -1);
    end

    // Reset mid-run
    run(80, 0, 1, 3, 1'b0, 400);

    dp_rst_cmd = 1'b0;
    repeat (2) next_cycle();
    check(result_count > 2000, $sformatf("%0d results compared", result_count));
    check(regs_done, "register checks finished");
    passed += regs_passed;
    failed += regs_failed;
    $display("casc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
