// Decisions and monitoring beats, timestamped and checked against expect.txt

class tb_trigger_sink;
  virtual tb_bdt_if vif;
  tb_case cs;
  tb_link_source link;
  tb_cover coverage;
  std::mailbox #(longint) reset_events;

  bit armed;
  bit done;
  longint last_expected_cycle;

  // Expected outputs by cycle, as an expect index, or index * MON_BEATS + beat for monitoring
  int decision_at[longint];
  int monitor_at[longint];

  longint decision_cycles[$];
  int matched_expects[$];
  int matched;
  bit reset_before;
  bit reset_flagged;
  int last_bank = -1;

  function new(virtual tb_bdt_if vif, tb_case cs, tb_link_source link,
               std::mailbox#(longint) reset_events);
    this.vif = vif;
    this.cs = cs;
    this.link = link;
    this.reset_events = reset_events;
  endfunction

  local function void arm();
    foreach (cs.expects[i]) begin
      longint cycle = cs.decision_cycle(cs.expects[i].slot);
      decision_at[cycle] = i;
      for (int beat = 0; beat < cs.expects[i].beats; beat++)
      monitor_at[cycle+beat] = i * MON_BEATS + beat;
      last_expected_cycle = cycle + MON_BEATS - 1;
    end
    if (cs.expects.size() == 0) last_expected_cycle = now_cycle;
    armed = 1;
  endfunction

  // Where an output cycle falls against the decision grid, for messages
  local function string grid_position(longint cycle);
    longint relative;
    longint slot;
    if (cs.m0 < 0) return "before the stream";
    relative = cycle - cs.decision_cycle(0);
    slot = longint'($floor(real'(relative) / real'(SLOT_CYCLES) + 0.5));
    relative -= slot * SLOT_CYCLES;
    return $sformatf("slot %0d %s%0d cycles", slot, (relative < 0) ? "" : "+", relative);
  endfunction

  local function string word_fields(logic [DEC_WORD_W-1:0] word);
    return $sformatf(
        "xid %03h flags %02h bank %0d accept %0d trig %02h",
        word[31:20],
        word[19:12],
        word[9],
        word[8],
        word[7:0]
    );
  endfunction

  // Outputs are quiet from the second reset cycle through the first cycle after rst_ni rises
  local function void check_reset_outputs();
    bit in_reset = reset_before;
    reset_before = !vif.rst_ni;
    if (!in_reset) begin
      reset_flagged = 0;
      return;
    end
    if (reset_flagged) return;
    if (vif.dec_valid_o || vif.mon_valid_o || vif.irq_o || vif.s_axi_awready || vif.s_axi_wready ||
        vif.s_axi_arready || vif.s_axi_bvalid || vif.s_axi_rvalid) begin
      report_error($sformatf(
                   "output active in reset: dec %0d mon %0d irq %0d ready %b%b%b resp %b%b",
                   vif.dec_valid_o,
                   vif.mon_valid_o,
                   vif.irq_o,
                   vif.s_axi_awready,
                   vif.s_axi_wready,
                   vif.s_axi_arready,
                   vif.s_axi_bvalid,
                   vif.s_axi_rvalid
                   ));
      reset_flagged = 1;
    end
  endfunction

  local function void check_decision();
    bit expected = armed && decision_at.exists(now_cycle);
    tb_expect entry;
    if (expected) entry = cs.expects[decision_at[now_cycle]];

    if (vif.dec_valid_o) begin
      decision_cycles.push_back(now_cycle);
      if (!expected) begin
        report_error($sformatf(
                     "unexpected decision at cycle %0d (%s): %08h (%s)",
                     now_cycle,
                     grid_position(
                         now_cycle
                     ),
                     vif.dec_word_o,
                     word_fields(
                         vif.dec_word_o
                     )
                     ));
        return;
      end
      matched++;
      matched_expects.push_back(decision_at[now_cycle]);
      if (coverage != null)
        coverage.sample_decision(cs, entry.slot, vif.dec_word_o,
                                 last_bank >= 0 && last_bank != int'(vif.dec_word_o[9]));
      last_bank = int'(vif.dec_word_o[9]);
      if (vif.dec_word_o != entry.word)
        report_error($sformatf(
                     "slot %0d decision %08h (%s), expected %08h (%s)",
                     entry.slot,
                     vif.dec_word_o,
                     word_fields(
                         vif.dec_word_o
                     ),
                     entry.word,
                     word_fields(
                         entry.word
                     )
                     ));
    end else if (expected) begin
      report_error($sformatf(
                   "slot %0d decision missing at cycle %0d, expected %08h (%s)",
                   entry.slot,
                   now_cycle,
                   entry.word,
                   word_fields(
                       entry.word
                   )
                   ));
    end
  endfunction

  local function void check_monitor();
    bit expected = armed && monitor_at.exists(now_cycle);
    tb_expect entry;
    int beat;
    if (expected) begin
      entry = cs.expects[monitor_at[now_cycle]/MON_BEATS];
      beat  = monitor_at[now_cycle] % MON_BEATS;
    end

    if (vif.mon_sop_o && !vif.mon_valid_o) report_error("mon_sop_o high without mon_valid_o");
    if (vif.mon_valid_o) begin
      if (!expected) begin
        report_error($sformatf(
                     "unexpected monitoring beat at cycle %0d (%s): sop %0d data %016h",
                     now_cycle,
                     grid_position(
                         now_cycle
                     ),
                     vif.mon_sop_o,
                     vif.mon_data_o
                     ));
        return;
      end
      if (vif.mon_sop_o != (beat == 0))
        report_error(
            $sformatf(
            "slot %0d monitoring beat %0d has mon_sop_o %0d", entry.slot, beat, vif.mon_sop_o));
      if (vif.mon_data_o != entry.mon[beat])
        report_error($sformatf(
                     "slot %0d monitoring beat %0d %016h, expected %016h",
                     entry.slot,
                     beat,
                     vif.mon_data_o,
                     entry.mon[beat]
                     ));
    end else if (expected) begin
      report_error($sformatf(
                   "slot %0d monitoring beat %0d missing at cycle %0d", entry.slot, beat, now_cycle
                   ));
    end
  endfunction

  task run();
    forever begin
      @(negedge vif.clk_i);
      #(SETTLE_PS);
      if (!armed && cs.m0 >= 0) arm();
      check_reset_outputs();
      check_decision();
      check_monitor();
      if (armed && now_cycle >= last_expected_cycle) done = 1;
    end
  endtask

  // Latest and earliest last word of the crossing's in-window frames, relative to M_0
  local function void last_words(int slot, output longint latest, output longint earliest);
    latest   = -1;
    earliest = -1;
    if (slot >= cs.num_slots) return;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int fault = cs.slots[slot].fault[lane];
      longint cycle = link.last_word[slot*NUM_LANES+lane];
      if (cycle < 0 || fault == FAULT_MISSING || fault == FAULT_LATE || fault == FAULT_EARLY)
        continue;
      if (earliest < 0 || cycle < earliest) earliest = cycle;
      if (fault != FAULT_LENGTH && cycle > latest) latest = cycle;
    end
  endfunction

  function void final_checks();
    longint resets[$];
    longint event_cycle;
    longint latency_min = -1;
    longint latency_max = -1;
    longint any_lane_max = -1;
    longint all_min = -1;
    longint all_max = -1;
    int measured = 0;
    int skipped = 0;
    longint slots_spanned = 0;
    longint first;
    int next_reset = 0;

    if (matched != cs.expects.size())
      report_error($sformatf(
                   "%0d of %0d expected decisions received on time", matched, cs.expects.size()));

    // Latency of every decision that arrived in its own cycle
    foreach (matched_expects[i]) begin
      int slot = cs.expects[matched_expects[i]].slot;
      longint latest;
      longint earliest;
      longint seen = cs.decision_cycle(slot) - cs.m0;
      last_words(slot, latest, earliest);
      if (earliest >= 0 && (any_lane_max < 0 || seen - earliest > any_lane_max))
        any_lane_max = seen - earliest;
      if (latest >= 0 && (all_min < 0 || seen - latest < all_min)) all_min = seen - latest;
      if (latest >= 0 && seen - latest > all_max) all_max = seen - latest;
      if (latest != cs.t0_cycle(slot) - cs.m0) begin
        skipped++;
        continue;
      end
      measured++;
      if (latency_min < 0 || seen - latest < latency_min) latency_min = seen - latest;
      if (seen - latest > latency_max) latency_max = seen - latest;
    end
    if (measured > 0)
      $display(
          "latency: latest lane at T0 to decision min %0d max %0d over %0d crossings, L %0d",
          latency_min,
          latency_max,
          measured,
          cs.latency
      );
    else $display("latency: no crossing had its latest lane at T0, L %0d", cs.latency);
    $display("latency: latest lane to decision min %0d max %0d over all crossings (%0d)", all_min,
             all_max, measured + skipped);
    $display("latency: any lane to decision max %0d (target %0d when L <= %0d)", any_lane_max,
             LATENCY_TARGET, LATENCY_TARGET_MAX_L);
    if (measured > 0 && (latency_min != cs.latency || latency_max != cs.latency))
      report_error($sformatf(
                   "latency min %0d max %0d, programmed L %0d", latency_min, latency_max, cs.latency
                   ));
    // A run with idle links has no lane word to measure from
    if (cs.latency <= LATENCY_TARGET_MAX_L && any_lane_max > longint'(LATENCY_TARGET))
      report_error($sformatf(
                   "a lane's last word is %0d cycles before its decision, target %0d",
                   any_lane_max,
                   LATENCY_TARGET
                   ));

    // Throughput between resets
    while (reset_events.try_get(event_cycle) != 0) resets.push_back(event_cycle);
    resets.sort();
    foreach (decision_cycles[i]) begin
      split_segment(resets, next_reset, i, first, slots_spanned);
    end
    if (decision_cycles.size() > 0)
      slots_spanned += (decision_cycles[decision_cycles.size()-1] - first) / SLOT_CYCLES + 1;
    if (slots_spanned > 0) begin
      $display("throughput: %0d decisions over %0d slots after lock (%.3f per slot)",
               decision_cycles.size(), slots_spanned,
               real'(decision_cycles.size()) / real'(slots_spanned));
      if (decision_cycles.size() != slots_spanned)
        report_error(
            $sformatf(
            "throughput: %0d decisions over %0d slots", decision_cycles.size(), slots_spanned));
    end else begin
      $display("throughput: no decisions seen");
    end
  endfunction

  // Close the running segment when a reset lies between two decisions
  local function void split_segment(ref longint resets[$], ref int next_reset, input int index,
                                    ref longint first, ref longint slots_spanned);
    longint cycle = decision_cycles[index];
    bit crossed = 0;
    while (next_reset < resets.size() && resets[next_reset] < cycle) begin
      crossed = 1;
      next_reset++;
    end
    if (index == 0) begin
      first = cycle;
    end else if (crossed) begin
      slots_spanned += (decision_cycles[index-1] - first) / SLOT_CYCLES + 1;
      first = cycle;
    end
  endfunction
endclass
