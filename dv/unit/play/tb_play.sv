// Unit testbench of the playback injector, in front of the link receiver
module tb_play;
  import ashl_pkg::*;

  localparam int REPORT_LIMIT = 10;
  localparam int IMAGE_WORDS = PB_LANE_WORDS;
  localparam int NEVER = 32'h7FFF_FFFF;

  // Clock and DUT
  logic clk = 1'b0;
  always #2 clk = ~clk;

  logic rst_n;
  logic dp_rst_n;
  logic marker;
  logic [XID_W-1:0] marker_xid;
  logic [NUM_LANES*LANE_W-1:0] ext_data;
  logic [NUM_LANES-1:0] ext_valid;
  logic [NUM_LANES-1:0] ext_sof;
  logic [NUM_LANES*LANE_W-1:0] rx_data;
  logic [NUM_LANES-1:0] rx_valid;
  logic [NUM_LANES-1:0] rx_sof;
  logic done;

  ashl_reg_request_if rreq ();
  ashl_seq_if seq_if ();
  rx_cfg_t cfg;
  ashl_rx_event_if events_if ();
  ashl_bank_if bank_if ();
  ashl_link_if beats_if ();

  assign bank_if.tag = 1'b0;
  assign bank_if.active = 1'b0;

  ashl_mon_play u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dp_rst_ni   (dp_rst_n),
      .req         (rreq),
      .seq         (seq_if),
      .rx_offset_i (cfg.rx_offset),
      .link_data_i (ext_data),
      .link_valid_i(ext_valid),
      .link_sof_i  (ext_sof),
      .link_data_o (rx_data),
      .link_valid_o(rx_valid),
      .link_sof_o  (rx_sof),
      .done_o      (done)
  );

  ashl_rx u_rx (
      .clk_i       (clk),
      .dp_rst_ni   (dp_rst_n),
      .link_data_i (rx_data),
      .link_valid_i(rx_valid),
      .link_sof_i  (rx_sof),
      .marker_i    (marker),
      .marker_xid_i(marker_xid),
      .cfg_i       (cfg),
      .events      (events_if),
      .bank        (bank_if),
      .seq         (seq_if),
      .beats       (beats_if)
  );

  // Score keeping
  int passed = 0;
  int failed = 0;
  int reported = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < REPORT_LIMIT) $display("FAIL: %s", what);
      reported++;
    end
  endfunction

  `include "tb_link_reference.svh"

  // Stimulus random numbers
  xorshift rng = new();

  // Reference state
  int cycle = 0;

  // Sequencer, with the marker of slot n of an epoch in cycle lock_cycle + 11 n
  bit seq_locked;
  int lock_cycle;
  bit [XID_W-1:0] lock_xid;

  // Markers
  bit marker_on;
  int marker_base;
  bit [XID_W-1:0] marker_xid0;

  // External links
  typedef enum int {
    EXT_IDLE,
    EXT_NOISE,
    EXT_FRAMES
  } ext_mode_e;

  ext_mode_e ext_mode;
  int ext_skew;
  bit [63:0] ext_frame[64][NUM_LANES][FRAME_WORDS];
  bit [XID_W-1:0] ext_frame_xid[64];

  // Registers and image
  bit [3:0] cfg_frames;
  bit [3:0] cfg_skew;
  bit cfg_keep;
  bit [15:0] cfg_count;
  bit [6:0] addr_word;
  bit [3:0] addr_lane;
  bit [31:0] data_lo;
  bit [63:0] image[NUM_LANES][IMAGE_WORDS];
  int rx_offset;

  // Playback: frames from cycle play_first, crossing play_xid first, play_total
  // crossings (NEVER when open-ended). A reset clears play_on.
  bit play_on;
  int play_first;
  bit [XID_W-1:0] play_xid;
  int play_total;
  int play_frames;
  bit play_keep;
  bit play_stopped;
  int done_count;
  int done_cycle;

  // Pending answer, checked one cycle after its request
  bit answer_due;
  bit answer_err;
  bit answer_err_open;
  bit [31:0] answer_rdata;
  string answer_what;
  bit answer_we;
  bit [AXI_ADDR_W-1:0] answer_addr;
  bit [31:0] answer_wdata;

  // Outcomes seen, each required once
  int starts_taken = 0;
  int stops_taken = 0;
  int plays_cut = 0;

  // Receiver events
  int lane_errors[NUM_LANE_ERR_KINDS][NUM_LANES];
  int beat_flags_link;
  bit count_rx;

  function automatic int play_last_cycle();
    if (play_total == NEVER) return NEVER;
    return play_first + SLOT_CYCLES * play_total - 1;
  endfunction

  function automatic bit is_armed(int c);
    return play_on && c < play_first;
  endfunction

  function automatic bit is_running(int c);
    return play_on && c >= play_first && c <= play_last_cycle();
  endfunction

  function automatic int marker_cycle(bit [XID_W-1:0] xid);
    return lock_cycle + SLOT_CYCLES * int'(XID_W'(xid - lock_xid));
  endfunction

  // Crossing ID of the slot that contains cycle c
  function automatic bit [XID_W-1:0] slot_at(int c);
    return lock_xid + XID_W'((c - lock_cycle) / SLOT_CYCLES);
  endfunction

  function automatic bit ahead_ok(bit [XID_W-1:0] xid, int c);
    bit [XID_W-1:0] ahead;
    if (!seq_locked || c < lock_cycle) return 1'b0;
    ahead = xid - slot_at(c);
    return ahead >= 4 && ahead <= 2047;
  endfunction

  // Expected link word of lane n in cycle c while playing
  function automatic bit [63:0] played_word(int c, int n);
    int offset;
    int k;
    int w;
    int f;
    bit [63:0] words[FRAME_WORDS];
    offset = c - play_first;
    k = offset / SLOT_CYCLES;
    w = offset % SLOT_CYCLES;
    f = k % play_frames;
    for (int j = 0; j < FRAME_WORDS; j++) words[j] = image[n][f*FRAME_WORDS+j];
    if (play_keep) return words[w];
    words[0][59:48] = play_xid + XID_W'(k);
    words[FRAME_WORDS-1][63:48] = crc_ref::frame(words);
    return words[w];
  endfunction

  // External traffic
  function automatic void make_ext_frame(bit [XID_W-1:0] xid);
    int slot;
    slot = int'(xid) % 64;
    ext_frame_xid[slot] = xid;
    for (int n = 0; n < NUM_LANES; n++) begin
      bit [63:0] words[FRAME_WORDS];
      for (int w = 0; w < FRAME_WORDS; w++) begin
        words[w] = rng.rnd64();
        words[w][63:48] = {4'(n), 12'h000};
        if (w == 0) words[w][59:48] = xid;
      end
      words[FRAME_WORDS-1][63:48] = crc_ref::frame(words);
      for (int w = 0; w < FRAME_WORDS; w++) ext_frame[slot][n][w] = words[w];
    end
  endfunction

  function automatic void drive_ext();
    ext_valid = '0;
    ext_sof   = '0;
    ext_data  = '0;
    case (ext_mode)
      EXT_NOISE: begin
        for (int n = 0; n < NUM_LANES; n++) begin
          ext_data[n*LANE_W+:LANE_W] = rng.rnd64();
          ext_valid[n] = rng.rnd(4) != 0;
          ext_sof[n] = rng.rnd(6) == 0;
        end
      end
      EXT_FRAMES: begin
        int offset;
        offset = cycle - (marker_base + rx_offset - ext_skew);
        if (marker_on && offset >= 0) begin
          int k;
          int w;
          bit [XID_W-1:0] xid;
          k   = offset / SLOT_CYCLES;
          w   = offset % SLOT_CYCLES;
          xid = marker_xid0 + XID_W'(k);
          if (ext_frame_xid[int'(xid)%64] == xid) begin
            for (int n = 0; n < NUM_LANES; n++) begin
              ext_data[n*LANE_W+:LANE_W] = ext_frame[int'(xid)%64][n][w];
              ext_valid[n] = 1'b1;
              ext_sof[n] = w == 0;
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void drive_marker();
    marker = 1'b0;
    marker_xid = XID_W'(rng.rnd(4096));
    if (marker_on && cycle >= marker_base && (cycle - marker_base) % SLOT_CYCLES == 0) begin
      marker = 1'b1;
      marker_xid = marker_xid0 + XID_W'((cycle - marker_base) / SLOT_CYCLES);
      if (ext_mode == EXT_FRAMES) make_ext_frame(marker_xid);
    end
  endfunction

  // Request of this cycle
  bit req_now;
  bit req_we;
  bit [AXI_ADDR_W-1:0] req_addr;
  bit [31:0] req_wdata;
  string req_what;

  // Compare outputs with the reference, then apply this cycle's request
  function automatic void evaluate();
    bit reset_now;
    bit playing;
    bit [NUM_LANES*LANE_W-1:0] want_data;
    bit [NUM_LANES-1:0] want_valid;
    bit [NUM_LANES-1:0] want_sof;
    bit want_done;

    reset_now = !rst_n || !dp_rst_n;

    // Reset ends playback and unlocks the sequencer
    if (!rst_n) begin
      cfg_frames = '0;
      cfg_skew = '0;
      cfg_keep = 1'b0;
      cfg_count = '0;
      addr_word = '0;
      addr_lane = '0;
      data_lo = '0;
    end
    if (reset_now) begin
      if (play_on) plays_cut++;
      play_on = 1'b0;
      seq_locked = 1'b0;
    end else if (!seq_locked && marker) begin
      seq_locked = 1'b1;
      lock_cycle = cycle;
      lock_xid   = marker_xid;
    end

    // Links and PB_DONE
    playing = is_running(cycle);
    want_data = ext_data;
    want_valid = ext_valid;
    want_sof = ext_sof;
    if (playing) begin
      for (int n = 0; n < NUM_LANES; n++) begin
        want_data[n*LANE_W+:LANE_W] = played_word(cycle, n);
      end
      want_valid = '1;
      want_sof   = ((cycle - play_first) % SLOT_CYCLES == 0) ? '1 : '0;
    end
    want_done = play_on && cycle == play_last_cycle();

    check(rx_valid == want_valid && rx_sof == want_sof, $sformatf(
          "cycle %0d: valid %h sof %h, want %h %h (playing %0b)",
          cycle,
          rx_valid,
          rx_sof,
          want_valid,
          want_sof,
          playing
          ));
    if (rx_data != want_data) begin
      for (int n = 0; n < NUM_LANES; n++) begin
        if (rx_data[n*LANE_W+:LANE_W] != want_data[n*LANE_W+:LANE_W]) begin
          check(1'b0, $sformatf(
                "cycle %0d lane %0d: data %h, want %h (playing %0b)",
                cycle,
                n,
                rx_data[n*LANE_W+:LANE_W],
                want_data[n*LANE_W+:LANE_W],
                playing
                ));
          break;
        end
      end
    end
    check(done == want_done, $sformatf("cycle %0d: done %0b, want %0b", cycle, done, want_done));
    if (done) begin
      done_count++;
      done_cycle = cycle;
    end

    // Answer to the request of the previous cycle
    if (answer_due) begin
      check(rreq.ack && (answer_err_open || rreq.err == answer_err) && rreq.rdata == answer_rdata,
            $sformatf(
            "cycle %0d %s: ack %0b err %0b rdata %h, want err %0b%s rdata %h",
            cycle,
            answer_what,
            rreq.ack,
            rreq.err,
            rreq.rdata,
            answer_err,
            answer_err_open ? " or not" : "",
            answer_rdata
            ));
      answer_due = 1'b0;
      if (answer_we && !(answer_err_open ? rreq.err : answer_err)) apply_write();
    end else begin
      check(!rreq.ack && !rreq.err, $sformatf("cycle %0d: answer without a request", cycle));
    end

    if (req_now) request_model();

    // Playback that ran to its end
    if (play_on && cycle >= play_last_cycle()) play_on = 1'b0;
  endfunction

  // Request outcome
  function automatic void request_model();
    bit refuse;
    bit open;
    bit [31:0] rdata;
    bit busy;
    bit [XID_W-1:0] xid;

    busy = is_armed(cycle) || is_running(cycle);
    refuse = 1'b0;
    open = 1'b0;
    rdata = '0;
    xid = req_wdata[11:0];

    if (!req_we) begin
      case (req_addr)
        REG_PB_CTRL: rdata = {30'd0, is_running(cycle), is_armed(cycle)};
        REG_PB_CFG: rdata = {cfg_count, 7'd0, cfg_keep, cfg_skew, cfg_frames};
        REG_PB_ADDR: rdata = {16'd0, addr_lane, 5'd0, addr_word};
        REG_PB_DATA_LO: rdata = data_lo;
        REG_PB_DATA_HI: rdata = '0;
        default: refuse = 1'b1;
      endcase
    end else begin
      case (req_addr)
        REG_PB_CTRL: begin
          bit start;
          bit stop;
          bit ahead;
          bit ahead_open;
          start = req_wdata[30];
          stop = req_wdata[31];
          // The current slot is any of the cycles the write may land in
          ahead = ahead_ok(xid, cycle);
          ahead_open = ahead != ahead_ok(xid, cycle + 1) || ahead != ahead_ok(xid, cycle + 2);
          if (start && stop) begin
            refuse = 1'b1;
          end else if (start) begin
            refuse = busy || !ahead;
            open   = !busy && ahead_open;
          end else if (stop) begin
            refuse = !is_running(cycle) || play_stopped || !ahead;
            open   = is_running(cycle) && !play_stopped && ahead_open;
          end
        end
        REG_PB_CFG, REG_PB_ADDR, REG_PB_DATA_LO: refuse = busy;
        REG_PB_DATA_HI: refuse = busy || addr_word > 87;
        default: refuse = 1'b1;
      endcase
    end

    answer_due = 1'b1;
    answer_err = refuse;
    answer_err_open = open;
    answer_rdata = refuse ? '0 : rdata;
    answer_what = req_what;
    answer_we = req_we;
    answer_addr = req_addr;
    answer_wdata = req_wdata;
  endfunction

  // Effect of an accepted write, applied when its answer arrives, which is
  // before anything can observe it. Where the outcome is left open, the
  // reference follows the answer.
  function automatic void apply_write();
    bit [XID_W-1:0] xid;
    xid = answer_wdata[11:0];
    case (answer_addr)
      REG_PB_CTRL: begin
        if (answer_wdata[30]) begin
          play_on = 1'b1;
          play_xid = xid;
          play_first = marker_cycle(xid) + rx_offset - ((cfg_skew > 8) ? 8 : int'(cfg_skew));
          play_total = (cfg_count == 0) ? NEVER : int'(cfg_count);
          play_frames = (cfg_frames == 0) ? 1 : (cfg_frames > 8) ? 8 : int'(cfg_frames);
          play_keep = cfg_keep;
          play_stopped = 1'b0;
          starts_taken++;
          if ($test$plusargs("trace"))
            $display(
                "cycle %0d START %0d total %0d first %0d R %0d K %0d lock %0d/%0d",
                cycle,
                xid,
                play_total,
                play_first,
                rx_offset,
                cfg_skew,
                lock_cycle,
                lock_xid
            );
        end else if (answer_wdata[31]) begin
          int stop_total;
          stop_total = int'(XID_W'(xid - play_xid));
          stops_taken++;
          play_stopped = 1'b1;
          if (stop_total < play_total) play_total = stop_total;
          if ($test$plusargs("trace"))
            $display("cycle %0d STOP %0d total %0d first %0d", cycle, xid, play_total, play_first);
        end
      end
      REG_PB_CFG: begin
        cfg_frames = answer_wdata[3:0];
        cfg_skew   = answer_wdata[7:4];
        cfg_keep   = answer_wdata[8];
        cfg_count  = answer_wdata[31:16];
      end
      REG_PB_ADDR: begin
        addr_word = answer_wdata[6:0];
        addr_lane = answer_wdata[15:12];
      end
      REG_PB_DATA_LO: data_lo = answer_wdata;
      REG_PB_DATA_HI: begin
        image[addr_lane][addr_word] = {answer_wdata, data_lo};
        addr_word = (addr_word == 87) ? 7'd0 : addr_word + 7'd1;
      end
      default: ;
    endcase
  endfunction

  // One cycle, driven at the falling edge and compared once the inputs settle. Test
  // code sets the inputs of the next cycle and waits for cycle_done.
  bit   rst_n_set;
  bit   dp_rst_n_set;
  int   rx_offset_set;
  event cycle_done;

  always begin
    @(negedge clk);
    rst_n = rst_n_set;
    dp_rst_n = dp_rst_n_set;
    cfg.rx_offset = RX_OFFSET_W'(rx_offset_set);
    drive_marker();
    drive_ext();
    rreq.req = req_now;
    rreq.we = req_we;
    rreq.addr = req_addr;
    rreq.wdata = req_wdata;
    #1;
    evaluate();
    req_now = 1'b0;
    cycle++;
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // Register access: request, answer in the next cycle, one idle cycle after
  task automatic access (bit we, bit [AXI_ADDR_W-1:0] addr, bit [31:0] wdata, string what);
    req_now = 1'b1;
    req_we = we;
    req_addr = addr;
    req_wdata = wdata;
    req_what = what;
    step();
    step();
    step();
  endtask

  task automatic write(bit [AXI_ADDR_W-1:0] addr, bit [31:0] wdata, string what);
    access (1'b1, addr, wdata, what);
  endtask

  task automatic read(bit [AXI_ADDR_W-1:0] addr, string what);
    access (1'b0, addr, '0, what);
  endtask

  // Last access answer
  bit last_err;
  always @(posedge clk) if (rreq.ack) last_err <= rreq.err;

  task automatic start_at(bit [XID_W-1:0] xid);
    write(REG_PB_CTRL, {2'b01, 18'd0, xid}, $sformatf("START %0d", xid));
  endtask

  task automatic stop_at(bit [XID_W-1:0] xid);
    write(REG_PB_CTRL, {2'b10, 18'd0, xid}, $sformatf("STOP %0d", xid));
  endtask

  task automatic write_cfg(int frames, int skew, bit keep, int count);
    write(REG_PB_CFG, {16'(count), 7'd0, keep, 4'(skew), 4'(frames)}, "PB_CFG");
  endtask

  // Image load of one lane
  task automatic load_lane(int lane, int first, bit [63:0] words[$]);
    write(REG_PB_ADDR, {16'd0, 4'(lane), 5'd0, 7'(first)}, "PB_ADDR");
    foreach (words[i]) begin
      write(REG_PB_DATA_LO, words[i][31:0], "PB_DATA_LO");
      write(REG_PB_DATA_HI, words[i][63:32], "PB_DATA_HI");
    end
  endtask

  task automatic load_random_image();
    for (int n = 0; n < NUM_LANES; n++) begin
      bit [63:0] words[$];
      for (int w = 0; w < IMAGE_WORDS; w++) words.push_back(rng.rnd64());
      load_lane(n, 0, words);
    end
  endtask

  // Relock at a new receive offset
  task automatic relock(int offset, ext_mode_e mode, int skew);
    dp_rst_n_set = 1'b0;
    rx_offset = offset;
    rx_offset_set = offset;
    ext_mode = mode;
    ext_skew = skew;
    for (int slot = 0; slot < 64; slot++) ext_frame_xid[slot] = 12'hFFF;
    idle(2);
    dp_rst_n_set = 1'b1;
    marker_on = 1'b1;
    marker_base = cycle + rng.rnd(SLOT_CYCLES);
    marker_xid0 = XID_W'(rng.rnd(4096));
    idle(SLOT_CYCLES + 2);
  endtask

  function automatic bit [XID_W-1:0] current_slot();
    return slot_at(cycle);
  endfunction

  task automatic wait_for_marker_cycle();
    while ((cycle - lock_cycle) % SLOT_CYCLES != 0) step();
  endtask

  task automatic wait_until(int last_cycle);
    while (cycle <= last_cycle) step();
  endtask

  // Receiver event counts
  always @(posedge clk) begin
    if (count_rx && dp_rst_n) begin
      for (int n = 0; n < NUM_LANES; n++) begin
        lane_errors[LANE_ERR_CRC][n] += int'(events_if.lane_crc[n]);
        lane_errors[LANE_ERR_LENGTH][n] += int'(events_if.lane_length[n]);
        lane_errors[LANE_ERR_TIMING][n] += int'(events_if.lane_timing[n]);
        lane_errors[LANE_ERR_XID][n] += int'(events_if.lane_xid[n]);
      end
      if (beats_if.valid && beats_if.eof && beats_if.ctx.flags[FLAG_LINK]) beat_flags_link++;
    end
  end

  function automatic void clear_rx_counts();
    for (int k = 0; k < NUM_LANE_ERR_KINDS; k++) begin
      for (int n = 0; n < NUM_LANES; n++) lane_errors[k][n] = 0;
    end
    beat_flags_link = 0;
  endfunction

  function automatic int lane_error_sum(int kind);
    int sum;
    sum = 0;
    for (int n = 0; n < NUM_LANES; n++) sum += lane_errors[kind][n];
    return sum;
  endfunction

  // CRC check value
  task automatic test_crc_check_value();
    bit [15:0] crc;
    string text;
    text = "123456789";
    crc  = 16'hFFFF;
    for (int i = 0; i < text.len(); i++) crc = crc_ref::update(crc, 64'(text[i]), 8);
    check(crc == 16'h29B1, $sformatf("CRC check value %h, want 29B1", crc));
  endtask

  // Playback aligned with the external lanes
  task automatic test_aligned();
    bit [XID_W-1:0] start;
    relock(20, EXT_FRAMES, 3);
    write_cfg(3, 3, 1'b0, 5);
    idle(6 * SLOT_CYCLES);
    clear_rx_counts();
    count_rx = 1'b1;
    start = current_slot() + 12'd6;
    start_at(start);
    check(!last_err, "aligned: START refused");
    read(REG_PB_CTRL, "PB_CTRL while armed");
    wait_until(play_first + 3);
    read(REG_PB_CTRL, "PB_CTRL while running");
    write(REG_PB_ADDR, 32'h0000_1005, "PB_ADDR while running");
    start_at(current_slot() + 12'd8);
    stop_at(current_slot() + 12'd3);
    wait_until(play_last_cycle() + 6 * SLOT_CYCLES);
    count_rx = 1'b0;
    check(done_cycle == marker_cycle(start + 12'd4) + 20 - 3 + 10, $sformatf(
          "aligned: PB_DONE in cycle %0d", done_cycle));
    for (int k = 0; k < NUM_LANE_ERR_KINDS; k++) begin
      check(lane_error_sum(k) == 0, $sformatf(
            "aligned: %0d receiver errors of kind %0d", lane_error_sum(k), k));
    end
    check(beat_flags_link == 0, "aligned: crossing flagged LINK");
  endtask

  // KEEP sends stored fields, so a stale ID and a bad CRC reach the receiver
  task automatic test_keep();
    bit [XID_W-1:0] start;
    relock(12, EXT_FRAMES, 0);

    // Loading takes about 100 slots, so the start is chosen well ahead
    start = current_slot() + 12'd150;
    for (int n = 0; n < NUM_LANES; n++) begin
      bit [63:0] words[FRAME_WORDS];
      bit [63:0] queue[$];
      for (int w = 0; w < FRAME_WORDS; w++) begin
        words[w] = rng.rnd64();
        words[w][63:48] = {4'(n), 12'h000};
      end
      words[0][59:48] = (n == 2) ? start + 12'd1 : start;
      words[FRAME_WORDS-1][63:48] = crc_ref::frame(words);
      if (n == 5) words[FRAME_WORDS-1][50] ^= 1'b1;
      for (int w = 0; w < FRAME_WORDS; w++) queue.push_back(words[w]);
      load_lane(n, 0, queue);
    end
    write_cfg(1, 0, 1'b1, 1);
    clear_rx_counts();
    count_rx = 1'b1;
    start_at(start);
    check(!last_err, "keep: START refused");
    wait_until(play_last_cycle() + 4 * SLOT_CYCLES);
    count_rx = 1'b0;
    for (int n = 0; n < NUM_LANES; n++) begin
      check(lane_errors[LANE_ERR_CRC][n] == (n == 5 ? 1 : 0), $sformatf(
            "keep: lane %0d CRC errors %0d", n, lane_errors[LANE_ERR_CRC][n]));
      check(lane_errors[LANE_ERR_XID][n] == (n == 2 ? 1 : 0), $sformatf(
            "keep: lane %0d XID errors %0d", n, lane_errors[LANE_ERR_XID][n]));
    end
    check(lane_error_sum(LANE_ERR_LENGTH) == 0 && lane_error_sum(LANE_ERR_TIMING) == 0,
          "keep: length or timing errors");
  endtask

  // External lanes 8 cycles early and SKEW 0: the frame cut at the start has
  // a length error, and the frame that starts inside the span is missing
  task automatic test_cut();
    bit [XID_W-1:0] start;
    relock(30, EXT_FRAMES, 8);
    write_cfg(2, 0, 1'b0, 3);
    idle(6 * SLOT_CYCLES);
    clear_rx_counts();
    count_rx = 1'b1;
    start = current_slot() + 12'd5;
    start_at(start);
    wait_until(play_last_cycle() + 5 * SLOT_CYCLES);
    count_rx = 1'b0;
    for (int n = 0; n < NUM_LANES; n++) begin
      check(lane_errors[LANE_ERR_LENGTH][n] == 1 && lane_errors[LANE_ERR_TIMING][n] == 1, $sformatf(
            "cut: lane %0d length %0d timing %0d, want 1 and 1",
            n,
            lane_errors[LANE_ERR_LENGTH][n],
            lane_errors[LANE_ERR_TIMING][n]
            ));
    end
    check(lane_error_sum(LANE_ERR_CRC) == 0 && lane_error_sum(LANE_ERR_XID) == 0,
          "cut: CRC or XID errors");
  endtask

  // STOP of a continuous run
  task automatic test_stop();
    bit [XID_W-1:0] start;
    relock(8, EXT_NOISE, 0);
    write_cfg(8, 8, 1'b0, 0);
    stop_at(current_slot() + 12'd10);
    check(last_err, "stop: STOP accepted while idle");
    start = current_slot() + 12'd5;
    start_at(start);
    stop_at(current_slot() + 12'd10);
    check(last_err, "stop: STOP accepted while armed");
    write_cfg(1, 0, 1'b0, 0);
    write(REG_PB_DATA_HI, 32'h1234_5678, "PB_DATA_HI while armed");
    wait_until(play_first + 2);
    idle(20 * SLOT_CYCLES);
    write(REG_PB_CTRL, {2'b11, 18'd0, current_slot() + 12'd8}, "START and STOP");
    stop_at(current_slot() + 12'd3);
    check(last_err, "stop: STOP 3 ahead accepted");
    stop_at(current_slot() + 12'd2048);
    check(last_err, "stop: STOP 2048 ahead accepted");
    stop_at(current_slot() + 12'd7);
    check(!last_err, "stop: STOP refused");
    stop_at(current_slot() + 12'd5);
    check(last_err, "stop: second STOP accepted");
    wait_until(play_last_cycle() + 2 * SLOT_CYCLES);
    check(!play_on && done_cycle == play_last_cycle(), "stop: no PB_DONE");
  endtask

  // Resets during playback
  task automatic test_resets();
    int done_before;
    relock(40, EXT_NOISE, 0);
    write_cfg(4, 2, 1'b0, 0);
    start_at(current_slot() + 12'd5);
    wait_until(play_first + 30);
    done_before  = done_count;
    dp_rst_n_set = 1'b0;
    idle(1);
    dp_rst_n_set = 1'b1;
    idle(3 * SLOT_CYCLES);
    start_at(current_slot() + 12'd5);
    check(done_count == done_before, "resets: PB_DONE after a soft reset");

    // Hardware reset mid-run
    relock(17, EXT_NOISE, 0);
    write_cfg(5, 7, 1'b0, 9);
    start_at(current_slot() + 12'd4);
    wait_until(play_first + 50);
    rst_n_set = 1'b0;
    dp_rst_n_set = 1'b0;
    idle(2);
    rst_n_set = 1'b1;
    read(REG_PB_CFG, "PB_CFG after reset");
    read(REG_PB_ADDR, "PB_ADDR after reset");
    check(done_count == done_before, "resets: PB_DONE after a hardware reset");
  endtask

  // Register page
  task automatic test_registers();
    relock(8, EXT_IDLE, 0);
    read(REG_PB_DATA_HI, "PB_DATA_HI read");
    read(16'h0514, "unlisted 0x514");
    write(16'h05FC, 32'hFFFF_FFFF, "unlisted 0x5FC");
    write(REG_PB_CFG, 32'hFFFF_FFFF, "PB_CFG all ones");
    read(REG_PB_CFG, "PB_CFG");
    write(REG_PB_ADDR, 32'hFFFF_FFFF, "PB_ADDR all ones");
    read(REG_PB_ADDR, "PB_ADDR");
    write(REG_PB_DATA_HI, 32'h0, "PB_DATA_HI at word 127");
    write(REG_PB_ADDR, {16'd0, 4'd9, 5'd0, 7'd87}, "PB_ADDR word 87");
    write(REG_PB_DATA_LO, 32'hCAFE_0001, "PB_DATA_LO");
    read(REG_PB_DATA_LO, "PB_DATA_LO");
    write(REG_PB_DATA_HI, 32'hBEEF_0002, "PB_DATA_HI at word 87");
    read(REG_PB_ADDR, "PB_ADDR after wrap");
    write(REG_PB_CTRL, 32'h0000_0123, "PB_CTRL without command");
    start_at(current_slot() + 12'd3);
    start_at(current_slot() + 12'd2048);

    // In the marker cycle the new slot is already the current one
    wait_for_marker_cycle();
    start_at(current_slot() + 12'd3);
    check(last_err, "registers: START 3 ahead in the marker cycle accepted");
    wait_for_marker_cycle();
    start_at(current_slot() + 12'd2047);
    check(!last_err, "registers: START 2047 ahead in the marker cycle refused");
    read(REG_PB_CTRL, "PB_CTRL armed");
    dp_rst_n_set = 1'b0;
    idle(1);
    start_at(current_slot() + 12'd100);
    dp_rst_n_set = 1'b1;
    idle(2);
    read(REG_PB_CTRL, "PB_CTRL after reset");
  endtask

  // Random episodes
  task automatic test_random(int seed, int episodes);
    rng.rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    for (int e = 0; e < episodes; e++) begin
      int choice;
      int finish;
      relock(rng.rnd_range(8, 63), rng.rnd(3) == 0 ? EXT_IDLE : EXT_NOISE, 0);
      for (int i = rng.rnd(6); i > 0; i--) begin
        bit [63:0] words[$];
        int count;
        count = rng.rnd_range(1, 12);
        for (int w = 0; w < count; w++) words.push_back(rng.rnd64());
        load_lane(rng.rnd(NUM_LANES), rng.rnd(IMAGE_WORDS + 8), words);
      end
      write_cfg(rng.rnd(16), rng.rnd(16), rng.rnd(3) == 0, (rng.rnd(3) == 0) ? 0 : rng.rnd_range(
                1, 6));
      for (int i = rng.rnd(4); i > 0; i--) begin
        case (rng.rnd(
            4
        ))
          0: read(REG_PB_CFG, "PB_CFG");
          1: read(REG_PB_ADDR, "PB_ADDR");
          2: read(REG_PB_DATA_LO, "PB_DATA_LO");
          default: read(REG_PB_CTRL, "PB_CTRL");
        endcase
      end
      choice = rng.rnd(10);
      if (choice == 0) start_at(current_slot() + XID_W'(rng.rnd_range(2040, 2050)));
      else if (choice == 1) start_at(current_slot() + XID_W'(rng.rnd(5)));
      else start_at(current_slot() + XID_W'(rng.rnd_range(4, 12)));
      if (!play_on) continue;

      // Requests while armed and running
      finish = play_first + rng.rnd(6 * SLOT_CYCLES);
      while (cycle < finish) begin
        case (rng.rnd(
            6
        ))
          0: read(REG_PB_CTRL, "PB_CTRL");
          1: write_cfg(1, 1, 1'b0, 1);
          2: stop_at(current_slot() + XID_W'(rng.rnd_range(3, 9)));
          3: start_at(current_slot() + XID_W'(rng.rnd_range(4, 9)));
          default: idle(rng.rnd_range(1, 8));
        endcase
      end
      if (play_total == NEVER && rng.rnd(3) != 0)
        stop_at(current_slot() + XID_W'(rng.rnd_range(4, 9)));
      if (play_total == NEVER || rng.rnd(5) == 0) begin
        idle(rng.rnd(3 * SLOT_CYCLES));
        dp_rst_n_set = 1'b0;
        idle(1);
        dp_rst_n_set = 1'b1;
      end else begin
        wait_until(play_last_cycle() + rng.rnd(3));
      end
      read(REG_PB_CTRL, "PB_CTRL at the end");
    end
  endtask

  initial begin
    rng.rng_state = 64'h2545_F491_4F6C_DD1D;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    rst_n_set = 1'b0;
    dp_rst_n_set = 1'b0;
    req_now = 1'b0;
    req_we = 1'b0;
    req_addr = '0;
    req_wdata = '0;
    rreq.req = 1'b0;
    rreq.we = 1'b0;
    rreq.addr = '0;
    rreq.wdata = '0;
    cfg = '0;
    rx_offset_set = RX_OFFSET_MIN;
    cfg.lane_enable = '1;
    cfg.lock_good = 8'd4;
    cfg.lock_bad = 8'd2;
    rx_offset = RX_OFFSET_MIN;
    marker_on = 1'b0;
    ext_mode = EXT_IDLE;
    count_rx = 1'b0;
    play_on = 1'b0;
    done_count = 0;
    done_cycle = -1;
    answer_due = 1'b0;
    seq_locked = 1'b0;
    idle(3);
    rst_n_set = 1'b1;
    idle(2);

    test_crc_check_value();
    test_registers();
    load_random_image();
    test_aligned();
    test_keep();
    test_cut();
    load_random_image();
    test_stop();
    test_resets();
    for (int seed = 1; seed <= 4; seed++) test_random(seed, 25);

    $display("play: %0d starts, %0d stops, %0d PB_DONE, %0d playbacks ended by a reset",
             starts_taken, stops_taken, done_count, plays_cut);
    check(starts_taken > 0 && stops_taken > 0 && done_count > 0 && plays_cut > 0,
          "an outcome was never reached");
    $display("play: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "play: unit test failed");
    $finish;
  end

endmodule
