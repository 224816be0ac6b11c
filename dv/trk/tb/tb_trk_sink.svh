// Track frames on both output lanes, timestamped and checked against expect.txt

class tb_trk_sink;
  virtual tb_trk_if vif;
  tb_trk_case cs;

  // Traffic cycle 0 as an absolute cycle, -1 until setup is over
  longint start = -1;
  bit final_started;

  int next_expect;
  int frames_seen;
  bit reset_before;
  bit reset_flagged;
  bit reset_done;

  // Word 0 cycle and crossing ID of the latest frame, for the frames that follow the last one
  // expected
  longint last_word0 = -1;
  logic [XID_W-1:0] last_xid;
  longint tail_word0 = -1;
  int tail_frames;
  int tail_cut;

  // Words of the frame being received on each lane
  logic [LANE_W-1:0] lane_words[OUT_LANES][FRAME_WORDS];
  int lane_count[OUT_LANES];
  longint lane_word0[OUT_LANES];

  // Word 0 of every frame seen, in traffic cycles, with its crossing ID
  longint output_cycles[$];
  logic [XID_W-1:0] output_xids[$];

  function new(virtual tb_trk_if vif, tb_trk_case cs);
    this.vif = vif;
    this.cs = cs;
  endfunction

  local function string lane_word(int lane);
    return $sformatf("%016h", vif.trk_data_o[lane*LANE_W+:LANE_W]);
  endfunction

  // Outputs are quiet from the second reset cycle through the first cycle after rst_ni rises
  local function void check_reset_outputs();
    bit in_reset = reset_before;
    reset_before = !vif.rst_ni;
    if (!in_reset) begin
      reset_flagged = 0;
      return;
    end
    reset_done = 1;
    if (reset_flagged) return;
    if (vif.trk_valid_o != 0 || vif.trk_sof_o != 0 || vif.irq_o || vif.s_axi_awready ||
        vif.s_axi_wready || vif.s_axi_arready || vif.s_axi_bvalid || vif.s_axi_rvalid) begin
      report_error($sformatf(
                   "output active in reset: valid %b sof %b irq %0d ready %b%b%b resp %b%b",
                   vif.trk_valid_o,
                   vif.trk_sof_o,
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

  // Expected frame and word of a traffic cycle, or null
  local function tb_trk_frame expected_at(longint cycle, output int word);
    word = -1;
    while (next_expect < cs.expects.size() &&
           cycle >= cs.expects[next_expect].cycle + FRAME_WORDS)
      next_expect++;
    if (next_expect == cs.expects.size() || cycle < cs.expects[next_expect].cycle) return null;
    word = int'(cycle - cs.expects[next_expect].cycle);
    return cs.expects[next_expect];
  endfunction

  local function void check_expected(longint cycle, tb_trk_frame frame, int word);
    logic [OUT_LANES-1:0] sof = (word == 0) ? '1 : '0;
    if (word >= frame.shown) begin
      if (vif.trk_valid_o != '0 || vif.trk_sof_o != '0)
        report_error($sformatf(
                     "traffic cycle %0d, expect.txt:%0d word %0d: expected the frame cut after %0d words, seen valid %b sof %b",
                     cycle,
                     frame.line_number,
                     word,
                     frame.shown,
                     vif.trk_valid_o,
                     vif.trk_sof_o
                     ));
      return;
    end
    if (vif.trk_valid_o != '1 || vif.trk_sof_o != sof) begin
      report_error($sformatf(
                   "traffic cycle %0d, expect.txt:%0d word %0d: expected valid 11 sof %b, seen valid %b sof %b",
                   cycle,
                   frame.line_number,
                   word,
                   sof,
                   vif.trk_valid_o,
                   vif.trk_sof_o
                   ));
      return;
    end
    for (int lane = 0; lane < OUT_LANES; lane++)
    if (vif.trk_data_o[lane*LANE_W+:LANE_W] != frame.words[lane][word])
      report_error($sformatf(
                   "traffic cycle %0d, expect.txt:%0d lane %0d word %0d: expected %016h, seen %s",
                   cycle,
                   frame.line_number,
                   lane,
                   word,
                   frame.words[lane][word],
                   lane_word(
                       lane
                   )
                   ));
  endfunction

  // After the last expected frame the sequencer runs free and still sends a frame every slot
  // (a missing marker flags it MARKER). Such a frame is accepted when it follows the previous
  // frame with no gap, and it is checked for its form alone.
  local function bit tail_frame(longint cycle);
    bit after_last = cs.expects.size() == 0 || cycle >= cs.expects[$].cycle + FRAME_WORDS;
    int word = int'(cycle - tail_word0);

    if (tail_word0 >= 0 && word < FRAME_WORDS) begin
      if (vif.trk_valid_o == '1 && vif.trk_sof_o == '0) return 1;
      // Only a reset from the final host operations may cut a frame
      if (final_started && vif.trk_valid_o == '0 && vif.trk_sof_o == '0) begin
        tail_cut++;
        tail_word0 = -1;
        return 1;
      end
      return 0;
    end

    if (!after_last || last_word0 < 0 || cycle != last_word0 + SLOT_CYCLES) return 0;
    if (vif.trk_valid_o != '1 || vif.trk_sof_o != '1) return 0;
    tail_word0 = cycle;
    tail_frames++;
    return 1;
  endfunction

  local function void check_cycle();
    longint cycle = now_cycle - start;
    tb_trk_frame frame;
    int word;

    if (start < 0) begin
      if (reset_done && vif.rst_ni && (vif.trk_valid_o != 0 || vif.trk_sof_o != 0))
        report_error($sformatf(
                     "output frame during setup: valid %b sof %b", vif.trk_valid_o, vif.trk_sof_o));
      collect(-1);
      return;
    end

    frame = expected_at(cycle, word);
    if (frame != null) check_expected(cycle, frame, word);
    else if (!tail_frame(cycle) && (vif.trk_valid_o != 0 || vif.trk_sof_o != 0))
      report_error($sformatf(
                   "traffic cycle %0d: expected no frame, seen valid %b sof %b data %s %s",
                   cycle,
                   vif.trk_valid_o,
                   vif.trk_sof_o,
                   lane_word(
                       0
                   ),
                   lane_word(
                       1
                   )
                   ));
    collect(cycle);
  endfunction

  // Every lane's frame for its CRC and lane numbers, and word 0 for the latency
  local function void collect(longint cycle);
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      logic [LANE_W-1:0] data = vif.trk_data_o[lane*LANE_W+:LANE_W];
      if (!vif.trk_valid_o[lane]) continue;
      if (vif.trk_sof_o[lane]) begin
        lane_count[lane] = 0;
        lane_word0[lane] = cycle;
      end else if (lane_count[lane] == 0 || lane_count[lane] == FRAME_WORDS) begin
        continue;
      end
      lane_words[lane][lane_count[lane]] = data;
      lane_count[lane]++;
      if (lane_count[lane] == FRAME_WORDS) check_form(lane);
    end

    if (vif.trk_valid_o == '1 && vif.trk_sof_o == '1) begin
      logic [XID_W-1:0] xid = vif.trk_data_o[48+:XID_W];
      if (vif.trk_data_o[LANE_W+48+:XID_W] != xid)
        report_error($sformatf(
                     "traffic cycle %0d: crossing ID %03h on lane 0 and %03h on lane 1",
                     cycle,
                     xid,
                     vif.trk_data_o[LANE_W+48+:XID_W]
                     ));
      if (tail_word0 == cycle && xid != last_xid + 1'b1)
        report_error($sformatf(
                     "traffic cycle %0d: crossing ID %03h follows %03h", cycle, xid, last_xid));
      last_word0 = cycle;
      last_xid = xid;
      frames_seen++;
      output_cycles.push_back(cycle);
      output_xids.push_back(xid);
    end
  endfunction

  // CRC over the 11 words with the CRC field taken as zero, and the lane number in words 0 to 9
  local function void check_form(int lane);
    logic [LANE_W-1:0] words[FRAME_WORDS] = lane_words[lane];
    logic [15:0] crc = crc16_frame(words);
    logic [15:0] sent = words[FRAME_WORDS-1][63:48];
    if (crc != sent)
      report_error($sformatf(
                   "frame at traffic cycle %0d, lane %0d: expected CRC %04h, seen %04h",
                   lane_word0[lane],
                   lane,
                   crc,
                   sent
                   ));
    for (int w = 0; w < FRAME_WORDS - 1; w++)
    if (words[w][63:60] != 4'(lane))
      report_error($sformatf(
                   "frame at traffic cycle %0d, lane %0d word %0d: seen lane number %0d",
                   lane_word0[lane],
                   lane,
                   w,
                   words[w][63:60]
                   ));

    // A slot past the end of the traffic has no marker and no stubs
    if (lane_word0[lane] == tail_word0 &&
        lane_word0[lane] - cs.latency - cs.rx_offset - (FRAME_WORDS - 1) >= cs.cycles) begin
      bit empty = words[1][51:48] == 0;
      for (int w = 0; w < FRAME_WORDS - 1; w++) empty &= words[w][47:0] == 0;
      if (!words[1][54] || !empty)
        report_error($sformatf(
                     "frame at traffic cycle %0d, lane %0d: expected MARKER and no tracks in a slot past the traffic, seen word 1 %016h",
                     lane_word0[lane],
                     lane,
                     words[1]
                     ));
    end
  endfunction

  task run();
    forever begin
      @(negedge vif.clk_i);
      #(SETTLE_PS);
      check_reset_outputs();
      check_cycle();
    end
  endtask

  // Last word of every complete lane frame in the traffic, by crossing ID
  local function void lane_frame_ends(ref longint ends[int][$]);
    int count[NUM_LANES];
    logic [XID_W-1:0] xid[NUM_LANES];
    for (int line = 0; line < cs.cycles; line++)
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [LANE_W-1:0] data = cs.link_data[line][lane*LANE_W+:LANE_W];
      if (!cs.link_valid[line][lane]) continue;
      if (cs.link_sof[line][lane]) begin
        count[lane] = 0;
        xid[lane]   = data[48+:XID_W];
      end else if (count[lane] == 0 || count[lane] == FRAME_WORDS) begin
        continue;
      end
      count[lane]++;
      if (count[lane] == FRAME_WORDS) ends[int'(xid[lane])].push_back(line);
    end
  endfunction

  local function void report_latency();
    longint ends[int][$];
    longint latest_min = -1;
    longint latest_max = -1;
    longint earliest_min = -1;
    longint earliest_max = -1;
    int measured = 0;

    lane_frame_ends(ends);
    foreach (output_cycles[i]) begin
      longint cycle = output_cycles[i];
      longint latest = -1;
      longint earliest = -1;
      int xid = int'(output_xids[i]);
      if (!ends.exists(xid)) continue;
      for (int j = 0; j < ends[xid].size(); j++) begin
        longint last = ends[xid][j];
        if (last >= cycle || last < cycle - LATENCY_WINDOW) continue;
        if (latest < 0 || last > latest) latest = last;
        if (earliest < 0 || last < earliest) earliest = last;
      end
      if (latest < 0) continue;
      measured++;
      if (latest_min < 0 || cycle - latest < latest_min) latest_min = cycle - latest;
      if (cycle - latest > latest_max) latest_max = cycle - latest;
      if (earliest_min < 0 || cycle - earliest < earliest_min) earliest_min = cycle - earliest;
      if (cycle - earliest > earliest_max) earliest_max = cycle - earliest;
    end

    if (measured == 0) begin
      $display("latency: no output frame has lane frames of its crossing ID, L %0d", cs.latency);
      return;
    end
    $display("latency: %0d frames, L %0d, word 0 after the latest lane's last word min %0d max %0d",
             measured, cs.latency, latest_min, latest_max);
    $display("latency: word 0 after the earliest lane's last word min %0d max %0d (bound %0d when L <= %0d)",
             earliest_min, earliest_max, LATENCY_BOUND, LATENCY_BOUND_MAX_L);
  endfunction

  function void final_checks();
    if (start >= 0 && next_expect < cs.expects.size() &&
        now_cycle - start < cs.expects[$].cycle + FRAME_WORDS)
      report_error($sformatf(
                   "run ended at traffic cycle %0d, before the last expected frame",
                   now_cycle - start
                   ));
    $display("frames: %0d seen, %0d expected", frames_seen, cs.expects.size());
    if (tail_frames > 0)
      $display("frames: %0d after the last expected one, checked for form alone (%0d cut by a reset)",
               tail_frames, tail_cut);
    report_latency();
  endfunction
endclass
