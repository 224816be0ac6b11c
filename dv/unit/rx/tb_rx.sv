// Unit testbench of the link receiver
module tb_rx;
  import ashl_pkg::*;

  localparam int MAX_CYCLES = 3200;
  localparam int MAX_CROSSINGS = 280;
  localparam int WINDOW = SLIP_MAX;
  localparam int REPORT_LIMIT = 8;

  // Clock and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic dp_rst_n;
  logic [NUM_LANES*LANE_W-1:0] link_data;
  logic [NUM_LANES-1:0] link_valid;
  logic [NUM_LANES-1:0] link_sof;
  logic marker;
  logic [XID_W-1:0] marker_xid;

  rx_cfg_t cfg;
  ashl_rx_event_if events_if ();
  ashl_bank_if bank_if ();
  ashl_seq_if seq_if ();
  ashl_link_if beats_if ();

  ashl_rx u_dut (
      .clk_i       (clk),
      .dp_rst_ni   (dp_rst_n),
      .link_data_i (link_data),
      .link_valid_i(link_valid),
      .link_sof_i  (link_sof),
      .marker_i    (marker),
      .marker_xid_i(marker_xid),
      .cfg_i       (cfg),
      .events      (events_if),
      .bank        (bank_if),
      .seq         (seq_if),
      .beats       (beats_if)
  );

  // CRC block on its own
  logic [ CRC_W-1:0] crc_unit_in;
  logic [LANE_W-1:0] crc_unit_data;
  logic [ CRC_W-1:0] crc_unit_out;

  ashl_crc16_64 u_crc (
      .crc_i (crc_unit_in),
      .data_i(crc_unit_data),
      .crc_o (crc_unit_out)
  );

  // Receiver outputs of one cycle
  typedef struct packed {
    bit valid;
    bit sof;
    bit eof;
    bit [WORD_IDX_W-1:0] word;
    bit [XID_W-1:0] xid;
    bit bank;
    bit [FLAG_W-1:0] flags;
    bit sbe;
    bit [NUM_LANES-1:0] lane_crc;
    bit [NUM_LANES-1:0] lane_length;
    bit [NUM_LANES-1:0] lane_timing;
    bit [NUM_LANES-1:0] lane_xid;
    bit marker_error;
    bit lock_lost;
    bit locked_event;
    bit seq_locked;
    bit [NUM_LANES-1:0] lane_locked;
    bit bank_locked;
    bit slot_start;
    bit [XID_W-1:0] slot_xid;
    bit t0;
    bit [XID_W-1:0] t0_xid;
  } snap_t;

  // Fault kinds of the scenario plan
  typedef enum int {
    F_NONE,
    F_CRC,
    F_GAP,
    F_SHORT,
    F_MISSING,
    F_LATE,
    F_EARLY,
    F_XID
  } fault_e;

  typedef enum int {
    MK_OK,
    MK_MISSING,
    MK_WRONG,
    MK_EARLY,
    MK_LATE,
    MK_EXTRA
  } marker_fault_e;

  `include "tb_link_reference.svh"

  class rx_bench extends xorshift;
    int m0;
    int m1;
    int m2;
    string name;

    // Score keeping
    int passed = 0;
    int failed = 0;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL: %s", what);
      end
    endfunction

    // Stimulus, one entry per cycle
    bit [LANE_W-1:0] st_data[MAX_CYCLES][NUM_LANES];
    bit [NUM_LANES-1:0] st_valid[MAX_CYCLES];
    bit [NUM_LANES-1:0] st_sof[MAX_CYCLES];
    bit st_marker[MAX_CYCLES];
    bit [XID_W-1:0] st_marker_xid[MAX_CYCLES];
    bit st_rst_n[MAX_CYCLES];
    bit st_tag[MAX_CYCLES];
    bit [NUM_LANES-1:0] st_enable[MAX_CYCLES];
    int rx_offset;
    int lock_good;
    int lock_bad;
    int cycles;


    snap_t got[MAX_CYCLES];
    snap_t want[MAX_CYCLES];
    bit [PAYLOAD_W-1:0] got_obj[MAX_CYCLES][NUM_LANES];
    bit [PAYLOAD_W-1:0] want_obj[MAX_CYCLES][NUM_LANES];



    // Scenario plan
    fault_e fault_plan[MAX_CROSSINGS][NUM_LANES];
    marker_fault_e marker_plan[MAX_CROSSINGS];
    int skew[MAX_CROSSINGS][NUM_LANES];

    function void clear_plan();
      for (int k = 0; k < MAX_CROSSINGS; k++) begin
        marker_plan[k] = MK_OK;
        for (int n = 0; n < NUM_LANES; n++) begin
          fault_plan[k][n] = F_NONE;
          skew[k][n] = 0;
        end
      end
    endfunction

    function void set_skews(int k_first, int k_last, int lane_skew[NUM_LANES]);
      for (int k = k_first; k <= k_last; k++) begin
        for (int n = 0; n < NUM_LANES; n++) skew[k][n] = lane_skew[n];
      end
    endfunction

    function void clear_stim(int n_cycles, int offset, int good, int bad);
      cycles = n_cycles;
      rx_offset = offset;
      lock_good = good;
      lock_bad = bad;
      for (int t = 0; t < MAX_CYCLES; t++) begin
        st_valid[t] = '0;
        st_sof[t] = '0;
        st_marker[t] = 1'b0;
        st_marker_xid[t] = XID_W'(rnd(4096));
        st_rst_n[t] = t >= 4;
        st_tag[t] = rnd64() [0];
        st_enable[t] = '1;
        for (int n = 0; n < NUM_LANES; n++) st_data[t][n] = rnd64();
      end
    endfunction

    function bit [PAYLOAD_W-1:0] random_object();
      bit [PAYLOAD_W-1:0] object;
      object = PAYLOAD_W'(rnd64());
      object[PAYLOAD_W-1] = rnd(4) != 0;
      return object;
    endfunction

    function void put_word(int t, int lane, bit [LANE_W-1:0] word, bit sof);
      if (t < 0 || t >= MAX_CYCLES) return;
      st_data[t][lane]  = word;
      st_valid[t][lane] = 1'b1;
      st_sof[t][lane]   = sof;
    endfunction

    function void put_frame(int lane, int start, bit [XID_W-1:0] xid);
      bit [LANE_W-1:0] words[FRAME_WORDS];
      for (int j = 0; j < FRAME_WORDS; j++) begin
        words[j] = {4'(lane), (j == 0) ? xid : 12'h000, random_object()};
      end
      words[FRAME_WORDS-1][63:48] = crc_ref::frame(words);
      for (int j = 0; j < FRAME_WORDS; j++) put_word(start + j, lane, words[j], j == 0);
    endfunction

    function void put_marker(int t, bit [XID_W-1:0] xid);
      if (t < 0 || t >= MAX_CYCLES) return;
      st_marker[t] = 1'b1;
      st_marker_xid[t] = xid;
    endfunction

    // Markers and frames of a locked stretch
    function void build_traffic(int m0, bit [XID_W-1:0] x0, int k_first, int k_last);
      for (int k = k_first; k <= k_last; k++) begin
        int m;
        bit [XID_W-1:0] x;
        m = m0 + SLOT_CYCLES * k;
        x = x0 + XID_W'(k);

        case (marker_plan[k])
          MK_MISSING: ;
          MK_WRONG: put_marker(m, x + 12'd5);
          MK_EARLY: put_marker(m - 1, x);
          MK_LATE: put_marker(m + 1, x);
          MK_EXTRA: begin
            put_marker(m, x);
            put_marker(m + 6, x);
          end
          default: put_marker(m, x);
        endcase

        for (int n = 0; n < NUM_LANES; n++) begin
          int s;
          s = m + rx_offset - WINDOW + skew[k][n];
          case (fault_plan[k][n])
            F_MISSING: ;
            F_LATE: put_frame(n, m + rx_offset + 1, x);
            F_EARLY: put_frame(n, m + rx_offset - WINDOW - 1, x);
            F_XID: put_frame(n, s, x ^ 12'h5A5);
            F_SHORT: begin
              put_frame(n, m + rx_offset - WINDOW, x);
              put_frame(n, m + rx_offset - WINDOW + 4, x);
            end
            F_GAP: begin
              int gap;
              put_frame(n, s, x);
              gap = s + 1 + rnd(10);
              if (gap >= 0 && gap < MAX_CYCLES) st_valid[gap][n] = 1'b0;
            end
            F_CRC: begin
              int j;
              int bit_index;
              put_frame(n, s, x);
              j = s + rnd(FRAME_WORDS);
              bit_index = rnd(PAYLOAD_W);
              if (j >= 0 && j < MAX_CYCLES) st_data[j][n][bit_index] ^= 1'b1;
            end
            default: put_frame(n, s, x);
          endcase
        end
      end
    endfunction

    // Reference receiver over a whole scenario
    function bit sof_at(int t, int lane, int first, int last);
      if (t < first || t > last || t >= cycles) return 1'b0;
      return st_valid[t][lane] && st_sof[t][lane];
    endfunction

    function bit valid_at(int t, int lane, int last);
      if (t > last || t >= cycles) return 1'b0;
      return st_valid[t][lane];
    endfunction

    function void expect_lane_locked(int from, int last, bit [NUM_LANES-1:0] level);
      for (int t = from; t <= last; t++) want[t].lane_locked = level;
    endfunction

    function void reference_epoch(int first, int last_input);
      int last;
      int m0;
      int window_first;
      bit [XID_W-1:0] x0;
      bit [NUM_LANES-1:0] locked;
      int good_run[NUM_LANES];
      int bad_run[NUM_LANES];
      int good_limit;
      int bad_limit;

      last = (last_input + 1 < cycles) ? last_input + 1 : cycles - 1;
      m0   = -1;
      for (int t = first; t <= last_input; t++) begin
        if (st_marker[t]) begin
          m0 = t;
          break;
        end
      end
      if (m0 < 0) return;

      x0 = st_marker_xid[m0];
      window_first = m0 + rx_offset - WINDOW;
      locked = '0;
      good_limit = (lock_good == 0) ? 1 : lock_good;
      bad_limit = (lock_bad == 0) ? 1 : lock_bad;
      for (int n = 0; n < NUM_LANES; n++) begin
        good_run[n] = 0;
        bad_run[n]  = 0;
      end
      for (int t = m0 + 1; t <= last; t++) begin
        want[t].seq_locked  = 1'b1;
        want[t].bank_locked = 1'b1;
      end
      if (m0 + 1 <= last) want[m0+1].locked_event = 1'b1;

      for (int k = 0; m0 + SLOT_CYCLES * k + 1 <= last; k++) begin
        int m;
        int t0;
        bit [XID_W-1:0] x;
        bit tag;
        bit [NUM_LANES-1:0] enable;
        bit marker_bad;
        bit [NUM_LANES-1:0] kind_crc;
        bit [NUM_LANES-1:0] kind_length;
        bit [NUM_LANES-1:0] kind_timing;
        bit [NUM_LANES-1:0] kind_xid;
        bit [NUM_LANES-1:0] unlocked;
        bit lost;

        m = m0 + SLOT_CYCLES * k;
        x = x0 + XID_W'(k);
        t0 = m + rx_offset + FRAME_WORDS - 1;
        tag = st_tag[m+1];
        enable = st_enable[m+1];
        want[m+1].slot_start = 1'b1;
        want[m+1].slot_xid = x;

        // Marker of this slot
        marker_bad = 1'b0;
        if (k > 0 && (!st_marker[m] || st_marker_xid[m] != x)) marker_bad = 1'b1;
        for (int j = 1; j < SLOT_CYCLES; j++) begin
          if (m + j <= last_input && st_marker[m+j]) marker_bad = 1'b1;
        end
        if (m + 12 <= last) want[m+12].marker_error = marker_bad;

        if (t0 <= last) begin
          want[t0].t0 = 1'b1;
          want[t0].t0_xid = x;
        end

        // Lane checks and objects
        kind_crc = '0;
        kind_length = '0;
        kind_timing = '0;
        kind_xid = '0;
        for (int n = 0; n < NUM_LANES; n++) begin
          bit started;
          started = 1'b0;
          for (int s = m + rx_offset - WINDOW; s <= m + rx_offset; s++) begin
            bit short;
            bit [15:0] crc;
            if (!sof_at(s, n, window_first, last_input)) continue;
            started = 1'b1;
            if (st_data[s][n][59:48] != x) kind_xid[n] = 1'b1;
            short = 1'b0;
            for (int j = 1; j < FRAME_WORDS; j++) begin
              if (sof_at(s + j, n, window_first, last_input)) begin
                short = 1'b1;
                break;
              end
              if (!valid_at(s + j, n, last_input)) short = 1'b1;
            end
            if (short) begin
              kind_length[n] = 1'b1;
            end else begin
              crc = CRC_INIT;
              for (int j = 0; j < FRAME_WORDS; j++) begin
                bit [63:0] word;
                word = st_data[s+j][n];
                if (j == FRAME_WORDS - 1) word[63:48] = '0;
                crc = crc_ref::update(crc, word, 64);
              end
              if (crc != st_data[s+FRAME_WORDS-1][n][63:48]) kind_crc[n] = 1'b1;
            end
          end
          if (!started) kind_timing[n] = 1'b1;
          if (sof_at(m + rx_offset + 1, n, window_first, last_input)) kind_timing[n] = 1'b1;
          if (sof_at(m + rx_offset - WINDOW - 1, n, window_first, last_input))
            kind_timing[n] = 1'b1;

          // Word w comes from the latest frame of the window that reached it
          for (int w = 0; w < FRAME_WORDS; w++) begin
            int best;
            bit [PAYLOAD_W-1:0] object;
            int beat;
            best = -1;
            for (int s = m + rx_offset - WINDOW; s <= m + rx_offset; s++) begin
              bit reached;
              if (!sof_at(s, n, window_first, last_input)) continue;
              reached = 1'b1;
              for (int u = s + 1; u <= s + w; u++) begin
                if (sof_at(u, n, window_first, last_input)) reached = 1'b0;
              end
              if (reached && valid_at(s + w, n, last_input)) best = s;
            end
            object = (best >= 0) ? st_data[best+w][n][PAYLOAD_W-1:0] : '0;
            if (!enable[n] || !object[PAYLOAD_W-1]) object = '0;
            beat = t0 - 7 + w;
            if (beat <= last) want_obj[beat][n] = object;
          end
        end
        kind_crc &= enable;
        kind_length &= enable;
        kind_timing &= enable;
        kind_xid &= enable;

        // Beats
        for (int w = 0; w < FRAME_WORDS; w++) begin
          int beat;
          beat = t0 - 7 + w;
          if (beat > last) break;
          want[beat].valid = 1'b1;
          want[beat].sof   = w == 0;
          want[beat].eof   = w == FRAME_WORDS - 1;
          want[beat].word  = WORD_IDX_W'(w);
          want[beat].xid   = x;
          want[beat].bank  = tag;
        end

        // Judgement and lane lock, counted before the crossing is flagged
        if (t0 + LAT_RX > last) continue;
        lost = 1'b0;
        for (int n = 0; n < NUM_LANES; n++) begin
          bit good;
          good = !(kind_crc[n] || kind_length[n] || kind_timing[n] || kind_xid[n]);
          if (!enable[n]) begin
            locked[n]   = 1'b0;
            good_run[n] = 0;
            bad_run[n]  = 0;
          end else if (!locked[n]) begin
            good_run[n] = good ? good_run[n] + 1 : 0;
            if (good_run[n] >= good_limit) begin
              locked[n]   = 1'b1;
              good_run[n] = 0;
            end
          end else begin
            bad_run[n] = good ? 0 : bad_run[n] + 1;
            if (bad_run[n] >= bad_limit) begin
              locked[n] = 1'b0;
              bad_run[n] = 0;
              lost = 1'b1;
            end
          end
        end
        unlocked = enable & ~locked;
        want[t0+LAT_RX].flags[FLAG_LINK] = (kind_crc | kind_length | kind_timing | kind_xid) != '0;
        want[t0+LAT_RX].flags[FLAG_LOCK] = unlocked != '0;
        want[t0+LAT_RX].flags[FLAG_MARKER] = marker_bad;
        want[t0+LAT_RX].lane_crc = kind_crc;
        want[t0+LAT_RX].lane_length = kind_length;
        want[t0+LAT_RX].lane_timing = kind_timing;
        want[t0+LAT_RX].lane_xid = kind_xid;
        want[t0+LAT_RX].lock_lost = lost;
        expect_lane_locked(t0 + LAT_RX, last, locked);
      end
    endfunction

    function void reference();
      int t;
      for (int c = 0; c < cycles; c++) begin
        want[c] = '0;
        for (int n = 0; n < NUM_LANES; n++) want_obj[c][n] = '0;
      end
      t = 0;
      while (t < cycles) begin
        int last_input;
        if (!st_rst_n[t]) begin
          t++;
          continue;
        end
        last_input = t;
        while (last_input + 1 < cycles && st_rst_n[last_input+1]) last_input++;
        reference_epoch(t, last_input);
        t = last_input + 1;
      end
    endfunction

    // Scenario coverage counts
    function void report(string name);
      int crossings;
      int link;
      int lock;
      int marker;
      int kinds[NUM_LANE_ERR_KINDS];
      int lost;
      crossings = 0;
      link = 0;
      lock = 0;
      marker = 0;
      lost = 0;
      for (int k = 0; k < NUM_LANE_ERR_KINDS; k++) kinds[k] = 0;
      for (int t = 0; t < cycles; t++) begin
        if (want[t].eof) begin
          crossings++;
          link += int'(want[t].flags[FLAG_LINK]);
          lock += int'(want[t].flags[FLAG_LOCK]);
          marker += int'(want[t].flags[FLAG_MARKER]);
        end
        kinds[LANE_ERR_CRC] += $countones(want[t].lane_crc);
        kinds[LANE_ERR_LENGTH] += $countones(want[t].lane_length);
        kinds[LANE_ERR_TIMING] += $countones(want[t].lane_timing);
        kinds[LANE_ERR_XID] += $countones(want[t].lane_xid);
        lost += int'(want[t].lock_lost);
      end
      $display(
          "%s: %0d crossings, LINK %0d, LOCK %0d, MARKER %0d, lane errors crc %0d length %0d timing %0d xid %0d, lock lost %0d",
          name, crossings, link, lock, marker, kinds[LANE_ERR_CRC], kinds[LANE_ERR_LENGTH],
          kinds[LANE_ERR_TIMING], kinds[LANE_ERR_XID], lost);
    endfunction

    // Comparison with the reference
    function void compare(string name);
      int errors;
      errors = 0;
      for (int t = 1; t < cycles; t++) begin
        snap_t g;
        snap_t w;
        bit ok;
        g  = got[t];
        w  = want[t];
        ok = g.valid == w.valid;
        if (w.valid) begin
          ok &= g.sof == w.sof && g.eof == w.eof && g.word == w.word;
          ok &= g.xid == w.xid && g.bank == w.bank && g.sbe == 1'b0;
          if (w.eof) ok &= g.flags == w.flags;
          for (int n = 0; n < NUM_LANES; n++) ok &= got_obj[t][n] == want_obj[t][n];
        end
        ok &= g.lane_crc == w.lane_crc && g.lane_length == w.lane_length;
        ok &= g.lane_timing == w.lane_timing && g.lane_xid == w.lane_xid;
        ok &= g.marker_error == w.marker_error && g.lock_lost == w.lock_lost;
        ok &= g.locked_event == w.locked_event && g.seq_locked == w.seq_locked;
        ok &= g.bank_locked == w.bank_locked && g.lane_locked == w.lane_locked;
        ok &= g.slot_start == w.slot_start && (!w.slot_start || g.slot_xid == w.slot_xid);
        ok &= g.t0 == w.t0 && (!w.t0 || g.t0_xid == w.t0_xid);
        if (!ok) begin
          errors++;
          if (errors <= REPORT_LIMIT) begin
            $display("  %s cycle %0d: got %p", name, t, g);
            $display("  %s cycle %0d: want %p", name, t, w);
            for (int n = 0; n < NUM_LANES; n++) begin
              if (w.valid && got_obj[t][n] != want_obj[t][n]) begin
                $display("  lane %0d object got %h want %h", n, got_obj[t][n], want_obj[t][n]);
              end
            end
          end
        end
      end
      check(errors == 0, $sformatf("%s: %0d cycles differ from the reference", name, errors));
      report(name);
    endfunction


    // Directed check helpers
    function int count_eof();
      int count;
      count = 0;
      for (int t = 0; t < cycles; t++) count += int'(got[t].eof);
      return count;
    endfunction

    function int eof_of(int m0, int k);
      return m0 + SLOT_CYCLES * k + rx_offset + FRAME_WORDS - 1 + LAT_RX;
    endfunction

    function bit [NUM_LANES-1:0] lane_events(int t);
      return got[t].lane_crc | got[t].lane_length | got[t].lane_timing | got[t].lane_xid;
    endfunction

    // Test bodies
    function void setup_clean(int offset, bit max_skew);
      int lane_skew[NUM_LANES];
      name = $sformatf("clean R=%0d%s", offset, max_skew ? " max skew" : "");
      clear_plan();
      clear_stim(900, offset, 4, 2);
      for (int n = 0; n < NUM_LANES; n++) begin
        lane_skew[n] = max_skew ? ((n % 2 == 0) ? 0 : WINDOW) : rnd(WINDOW + 1);
      end
      lane_skew[3] = WINDOW;
      set_skews(0, 89, lane_skew);
      m0 = 20;
      build_traffic(m0, 12'hFF8, 0, 85);
    endfunction

    function void verify_clean(int offset, bit max_skew);
      int bad_timing;
      int lock_flagged;
      int lock_first;

      // Exact timing
      bad_timing   = 0;
      lock_flagged = 0;
      lock_first   = 0;
      for (int k = 0; eof_of(m0, k) < cycles; k++) begin
        int eof;
        eof = eof_of(m0, k);
        if (!got[eof].eof || !got[eof-LAT_RX].t0) bad_timing++;
        if (got[eof].xid != 12'hFF8 + 12'(k) || got[eof-LAT_RX].t0_xid != got[eof].xid)
          bad_timing++;
        if (got[eof].flags[FLAG_LOCK]) begin
          lock_flagged++;
          if (k < 3) lock_first++;
        end
        if (got[eof].flags[FLAG_LINK] || lane_events(eof) != '0) bad_timing++;
      end
      check(bad_timing == 0, $sformatf("%s: %0d crossings off T0+3 or flagged", name, bad_timing));
      check(count_eof() == (cycles - 1 - eof_of(m0, 0)) / SLOT_CYCLES + 1, $sformatf(
            "%s: %0d crossings out", name, count_eof()));
      check(lock_flagged == 3 && lock_first == 3, $sformatf(
            "%s: LOCK on %0d crossings, want the first 3", name, lock_flagged));
      check(got[m0+1].locked_event && got[m0+1].slot_start && !got[m0].seq_locked, $sformatf(
            "%s: lock not seen at the marker cycle plus one", name));
    endfunction

    function void setup_faults();
      int lane_skew[NUM_LANES];
      clear_plan();
      clear_stim(700, 14, 2, 2);
      for (int n = 0; n < NUM_LANES; n++) lane_skew[n] = rnd(WINDOW + 1);
      set_skews(0, 59, lane_skew);
      fault_plan[6][0] = F_CRC;
      fault_plan[8][1] = F_GAP;
      fault_plan[10][2] = F_SHORT;
      fault_plan[12][3] = F_MISSING;
      fault_plan[14][4] = F_LATE;
      fault_plan[16][5] = F_EARLY;
      fault_plan[18][6] = F_XID;
      fault_plan[22][7] = F_CRC;
      fault_plan[22][8] = F_GAP;
      fault_plan[22][9] = F_XID;
      fault_plan[22][10] = F_LATE;
      fault_plan[24][11] = F_EARLY;
      fault_plan[24][12] = F_MISSING;
      fault_plan[26][13] = F_SHORT;
      fault_plan[26][14] = F_CRC;
      fault_plan[28][15] = F_GAP;
      m0 = 7;
      build_traffic(m0, 12'h123, 0, 55);
      name = "faults";
    endfunction

    function void verify_faults();
      int missed;
      int extra;
      bit [NUM_LANES-1:0] touched[MAX_CROSSINGS];

      // Planned faults in their counters
      missed = 0;
      extra  = 0;
      for (int k = 0; k < MAX_CROSSINGS; k++) touched[k] = '0;
      for (int k = 1; k < 50; k++) begin
        for (int n = 0; n < NUM_LANES; n++) begin
          if (fault_plan[k][n] != F_NONE) begin
            touched[k-1][n] = 1'b1;
            touched[k][n]   = 1'b1;
            touched[k+1][n] = 1'b1;
          end
        end
      end
      for (int k = 6; k < 50; k++) begin
        int eof;
        eof = eof_of(m0, k);
        for (int n = 0; n < NUM_LANES; n++) begin
          case (fault_plan[k][n])
            F_CRC: if (!got[eof].lane_crc[n]) missed++;
            F_GAP, F_SHORT: if (!got[eof].lane_length[n]) missed++;
            F_MISSING, F_LATE, F_EARLY: if (!got[eof].lane_timing[n]) missed++;
            F_XID: if (!got[eof].lane_xid[n]) missed++;
            default: ;
          endcase
          if (!touched[k][n] && lane_events(eof) [n]) extra++;
        end
        if ((lane_events(eof) != '0) != got[eof].flags[FLAG_LINK]) extra++;
      end
      check(missed == 0, $sformatf("faults: %0d planned faults not counted", missed));
      check(extra == 0, $sformatf("faults: %0d events on untouched lanes", extra));
    endfunction

    function void setup_markers();
      int lane_skew[NUM_LANES];
      clear_plan();
      clear_stim(600, 9, 1, 1);
      for (int n = 0; n < NUM_LANES; n++) lane_skew[n] = rnd(WINDOW + 1);
      set_skews(0, 59, lane_skew);
      marker_plan[5] = MK_MISSING;
      marker_plan[8] = MK_WRONG;
      marker_plan[11] = MK_EARLY;
      marker_plan[14] = MK_LATE;
      marker_plan[17] = MK_EXTRA;
      marker_plan[21] = MK_WRONG;
      marker_plan[22] = MK_MISSING;
      m0 = 30;
      build_traffic(m0, 12'hFFE, 0, 50);
      name = "markers";
    endfunction

    function void verify_markers();
      int errors;
      int flagged_wrong;
      bit [MAX_CROSSINGS-1:0] bad_slot;

      bad_slot = '0;
      bad_slot[5] = 1'b1;
      bad_slot[8] = 1'b1;
      bad_slot[10] = 1'b1;
      bad_slot[11] = 1'b1;
      bad_slot[14] = 1'b1;
      bad_slot[17] = 1'b1;
      bad_slot[21] = 1'b1;
      bad_slot[22] = 1'b1;
      errors = 0;
      flagged_wrong = 0;
      for (int t = 0; t < cycles; t++) errors += int'(got[t].marker_error);
      for (int k = 0; eof_of(m0, k) < cycles; k++) begin
        int eof;
        eof = eof_of(m0, k);
        if (got[m0+SLOT_CYCLES*k+12].marker_error != bad_slot[k]) flagged_wrong++;
        if (got[eof].flags[FLAG_MARKER] != bad_slot[k]) flagged_wrong++;
        if (!got[eof].eof || got[eof].xid != 12'hFFE + 12'(k)) flagged_wrong++;
      end
      check(errors == 8, $sformatf("markers: %0d marker errors, want 8", errors));
      check(flagged_wrong == 0, $sformatf("markers: %0d slots flagged wrongly", flagged_wrong));
    endfunction

    function void setup_lock(int good, int bad);
      int lane_skew[NUM_LANES];
      name = $sformatf("lock GOOD=%0d BAD=%0d", good, bad);
      clear_plan();
      clear_stim(800, 8, good, bad);
      for (int n = 0; n < NUM_LANES; n++) lane_skew[n] = rnd(WINDOW + 1);
      set_skews(0, 79, lane_skew);
      fault_plan[12][0] = F_CRC;
      fault_plan[13][0] = F_CRC;
      fault_plan[14][0] = F_GAP;
      fault_plan[20][1] = F_XID;
      fault_plan[22][1] = F_XID;
      fault_plan[30][2] = F_MISSING;
      fault_plan[31][2] = F_MISSING;
      fault_plan[33][2] = F_MISSING;
      m0 = 12;
      build_traffic(m0, 12'h010, 0, 70);
    endfunction

    function void verify_lock(int good, int bad);
      int lost;

      lost = 0;
      for (int t = 0; t < cycles; t++) lost += int'(got[t].lock_lost);
      if (good == 0 && bad == 0) begin
        // Unlock and relock of a lane
        check(lost == 5, $sformatf("%s: %0d lock losses, want 5", name, lost));
        check(!got[eof_of(m0, 0)].flags[FLAG_LOCK], $sformatf(
              "%s: first crossing flagged LOCK", name));
        check(got[eof_of(m0, 15)].lane_locked == '1, $sformatf("%s: lane 0 not relocked", name));
      end else begin
        check(lost == 2, $sformatf("%s: %0d lock losses, want 2", name, lost));
        check(!got[eof_of(m0, 21)].flags[FLAG_LOCK], $sformatf("%s: single bad frame unlocked", name
              ));
      end
    endfunction

    function void setup_enable();
      int lane_skew[NUM_LANES];
      clear_plan();
      clear_stim(800, 30, 3, 2);
      for (int n = 0; n < NUM_LANES; n++) lane_skew[n] = rnd(WINDOW + 1);
      set_skews(0, 79, lane_skew);
      for (int k = 0; k < 80; k++) begin
        for (int n = 12; n < NUM_LANES; n++) fault_plan[k][n] = F_MISSING;
        fault_plan[k][12] = (k >= 30) ? F_NONE : F_MISSING;
      end
      fault_plan[40][3] = F_CRC;
      m0 = 5;
      build_traffic(m0, 12'h7F0, 0, 70);

      // Idle garbage and changing enables
      for (int t = 0; t < MAX_CYCLES; t++) begin
        for (int n = 13; n < NUM_LANES; n++) begin
          st_valid[t][n] = rnd(2) != 0;
          st_sof[t][n]   = rnd(5) == 0;
        end
        st_enable[t] = 16'h0FFF;
        if (t >= m0 + SLOT_CYCLES * 32 + 4) st_enable[t][12] = 1'b1;
        if (t >= m0 + SLOT_CYCLES * 36 + 7 && t < m0 + SLOT_CYCLES * 45 + 2) st_enable[t][3] = 1'b0;
        if (t == m0 + SLOT_CYCLES * 50 + 1) st_enable[t] = 16'h00FF;
      end
      name = "enable";
    endfunction

    function void verify_enable();
      int leaks;
      int quiet;

      leaks = 0;
      quiet = 0;
      for (int t = 1; t < cycles; t++) begin
        if (got[t].valid) begin
          for (int n = 13; n < NUM_LANES; n++) if (got_obj[t][n] != '0) leaks++;
        end
        if ((lane_events(t) & 16'hE000) != '0) leaks++;
      end
      for (int k = 37; k < 45; k++) begin
        if (got[eof_of(m0, k)].lane_crc[3] || got[eof_of(m0, k)].lane_locked[3]) quiet++;
      end
      check(leaks == 0, $sformatf("enable: %0d objects or events from disabled lanes", leaks));
      check(quiet == 0, $sformatf("enable: %0d events from lane 3 while disabled", quiet));
      check(got[eof_of(m0, 34)].flags[FLAG_LOCK] && got[eof_of(m0, 34)].lane_locked[12] == 1'b0,
            "enable: newly enabled lane did not start unlocked");
    endfunction

    function void setup_reset();
      int lane_skew[NUM_LANES];
      clear_plan();
      clear_stim(1100, 20, 2, 2);
      for (int n = 0; n < NUM_LANES; n++) lane_skew[n] = rnd(WINDOW + 1);
      set_skews(0, 99, lane_skew);

      // Resets under traffic
      m0 = 10;
      build_traffic(m0, 12'h200, 0, 40);
      st_rst_n[m0+SLOT_CYCLES*15+4] = 1'b0;
      for (int t = 500; t < 540; t++) st_rst_n[t] = 1'b0;
      for (int t = 480; t < MAX_CYCLES; t++) begin
        st_valid[t] = '0;
        st_sof[t] = '0;
        st_marker[t] = 1'b0;
      end
      m1 = 540;
      for (int k = 0; k < 40; k++) begin
        for (int n = 0; n < NUM_LANES; n++) skew[k][n] = (n + k / 20) % (WINDOW + 1);
      end
      build_traffic(m1 - 22, 12'hABC, 0, 2);
      build_traffic(m1, 12'h0F0, 0, 40);
      m2   = m1;
      name = "reset";
    endfunction

    function void verify_reset();
      int events;
      int beats_in_reset;

      events = 0;
      beats_in_reset = 0;
      for (int t = 0; t < cycles; t++) events += int'(got[t].locked_event);
      for (int t = 501; t <= 540; t++) beats_in_reset += int'(got[t].valid || got[t].seq_locked);
      check(events == 3, $sformatf("reset: %0d locks, want 3", events));
      check(beats_in_reset == 0, $sformatf("reset: %0d busy cycles during reset", beats_in_reset));
      check(got[m2+1].locked_event && got[eof_of(m2, 0)].xid == 12'h0F0,
            "reset: marker in the first cycle after reset did not lock");
    endfunction

    function void setup_random(int seed, int n_cycles);
      int lane_skew[NUM_LANES];
      rng_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd1;
      name = $sformatf("random seed %0d", seed);
      clear_plan();
      clear_stim(n_cycles, RX_OFFSET_MIN + rnd(RX_OFFSET_MAX - RX_OFFSET_MIN + 1), rnd(5), rnd(4));
      for (int n = 0; n < NUM_LANES; n++) lane_skew[n] = rnd(WINDOW + 1);
      for (int k = 0; k < MAX_CROSSINGS; k++) begin
        for (int n = 0; n < NUM_LANES; n++) begin
          if (rnd(40) == 0) lane_skew[n] = rnd(WINDOW + 1);
          skew[k][n] = lane_skew[n];
          if (rnd(25) == 0) fault_plan[k][n] = fault_e'(1 + rnd(7));
        end
        if (rnd(30) == 0) marker_plan[k] = marker_fault_e'(1 + rnd(5));
      end
      m0 = 6 + rnd(20);
      build_traffic(m0, XID_W'(rnd(4096)), 0, (n_cycles - m0) / SLOT_CYCLES);
      for (int t = 0; t < MAX_CYCLES; t++) begin
        if (t > 0 && rnd(60) != 0) st_enable[t] = st_enable[t-1];
        else if (t > 0) st_enable[t] = st_enable[t-1] ^ (16'h1 << rnd(16));
      end
      if (rnd(2) == 0) begin
        int at;
        at = n_cycles / 2 + rnd(200);
        for (int t = at; t < at + 1 + rnd(4); t++) st_rst_n[t] = 1'b0;
      end
    endfunction


  endclass

  rx_bench bench;

  // Stimulus and recording
  task automatic run();
    for (int t = 0; t < bench.cycles; t++) begin
      @(negedge clk);
      bench.got[t].valid = beats_if.valid;
      bench.got[t].sof = beats_if.sof;
      bench.got[t].eof = beats_if.eof;
      bench.got[t].word = beats_if.word;
      bench.got[t].xid = beats_if.ctx.xid;
      bench.got[t].bank = beats_if.ctx.bank;
      bench.got[t].flags = beats_if.ctx.flags;
      bench.got[t].sbe = beats_if.ctx.sbe;
      bench.got[t].lane_crc = events_if.lane_crc;
      bench.got[t].lane_length = events_if.lane_length;
      bench.got[t].lane_timing = events_if.lane_timing;
      bench.got[t].lane_xid = events_if.lane_xid;
      bench.got[t].marker_error = events_if.marker_error;
      bench.got[t].lock_lost = events_if.lock_lost;
      bench.got[t].locked_event = events_if.seq_locked_event;
      bench.got[t].seq_locked = events_if.seq_locked;
      bench.got[t].lane_locked = events_if.lane_locked;
      bench.got[t].bank_locked = bank_if.seq_locked;
      bench.got[t].slot_start = bank_if.slot_start;
      bench.got[t].slot_xid = bank_if.slot_xid;
      bench.got[t].t0 = seq_if.t0;
      bench.got[t].t0_xid = seq_if.xid;
      for (int n = 0; n < NUM_LANES; n++) bench.got_obj[t][n] = beats_if.payload[n];

      dp_rst_n = bench.st_rst_n[t];
      marker = bench.st_marker[t];
      marker_xid = bench.st_marker_xid[t];
      link_valid = bench.st_valid[t];
      link_sof = bench.st_sof[t];
      for (int n = 0; n < NUM_LANES; n++) link_data[n*LANE_W+:LANE_W] = bench.st_data[t][n];
      bank_if.tag = bench.st_tag[t];
      bank_if.active = bench.st_tag[t];
      cfg.rx_offset = RX_OFFSET_W'(bench.rx_offset);
      cfg.lane_enable = bench.st_enable[t];
      cfg.lock_good = 8'(bench.lock_good);
      cfg.lock_bad = 8'(bench.lock_bad);
    end
  endtask

  task automatic scenario();
    run();
    bench.reference();
    bench.compare(bench.name);
  endtask

  task automatic test_crc();
    bit [15:0] crc;
    int errors;
    string check_text;
    check_text = "123456789";
    crc = CRC_INIT;
    for (int i = 0; i < check_text.len(); i++) crc = crc_ref::update(crc, 64'(check_text[i]), 8);
    bench.check(crc == 16'h29B1, $sformatf("crc: check value %h", crc));

    errors = 0;
    for (int i = 0; i < 2000; i++) begin
      crc_unit_in   = 16'(bench.rnd64());
      crc_unit_data = bench.rnd64();
      if (i % 7 == 0) crc_unit_data = '0;
      if (i % 11 == 0) crc_unit_data = '1;
      #1;
      if (crc_unit_out != crc_ref::update(crc_unit_in, crc_unit_data, 64)) errors++;
    end
    bench.check(errors == 0, $sformatf("crc: %0d of 2000 words differ", errors));
  endtask

  initial begin
    dp_rst_n = 1'b0;
    marker = 1'b0;
    marker_xid = '0;
    link_valid = '0;
    link_sof = '0;
    link_data = '0;
    cfg = '0;
    bank_if.tag = 1'b0;
    bank_if.active = 1'b0;
    bench = new();

    test_crc();
    bench.setup_clean(8, 1'b0);
    scenario();
    bench.verify_clean(8, 1'b0);
    bench.setup_clean(8, 1'b1);
    scenario();
    bench.verify_clean(8, 1'b1);
    bench.setup_clean(63, 1'b1);
    scenario();
    bench.verify_clean(63, 1'b1);
    bench.setup_clean(37, 1'b0);
    scenario();
    bench.verify_clean(37, 1'b0);
    bench.setup_faults();
    scenario();
    bench.verify_faults();
    bench.setup_markers();
    scenario();
    bench.verify_markers();
    bench.setup_lock(3, 2);
    scenario();
    bench.verify_lock(3, 2);
    bench.setup_lock(0, 0);
    scenario();
    bench.verify_lock(0, 0);
    bench.setup_enable();
    scenario();
    bench.verify_enable();
    bench.setup_reset();
    scenario();
    bench.verify_reset();
    for (int seed = 1; seed <= 6; seed++) begin
      bench.setup_random(seed, 3000);
      scenario();
    end

    $display("rx: %0d passed, %0d failed", bench.passed, bench.failed);
    if (bench.failed != 0) $fatal(1, "rx: unit test failed");
    $finish;
  end

endmodule
