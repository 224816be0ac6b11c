// Track trigger case as written by the generator: host operations, traffic and expected frames

typedef enum int {
  TRK_WRITE,
  TRK_READ,
  TRK_PAUSE
} tb_trk_kind_e;

class tb_trk_op extends tb_bus_op;
  string path;
  tb_trk_kind_e kind;
  int cycles;
endclass

// One access of timed.txt: presented in traffic cycle at, expected to be accepted in accept and
// answered in respond
class tb_trk_timed_op extends tb_trk_op;
  longint at;
  longint accept;
  longint respond;
  // Answered in accept + 2 or later and by respond, the cycle being left to the design
  bit respond_bound;
  // Never answered, because rst_ni falls in respond before the response
  bit cut;
endclass

// Expected irq_o from a traffic cycle on, with the IRQ_STATUS and IRQ_ENABLE behind it
class tb_trk_irq_change;
  int line_number;
  longint cycle;
  bit level;
  logic [31:0] status;
  logic [31:0] enable;
endclass

class tb_trk_frame;
  int line_number;
  longint cycle;
  // Words sent before a reset cut the frame
  int shown = FRAME_WORDS;
  logic [LANE_W-1:0] words[OUT_LANES][FRAME_WORDS];
endclass

class tb_trk_case;
  string dir;
  string meta[string];
  int cycles;
  int frames;
  int latency;
  int rx_offset;
  int irq_until;
  int final_start;

  tb_trk_op setup_ops[$];
  tb_trk_op final_ops[$];
  tb_trk_timed_op timed_ops[$];
  tb_trk_frame expects[$];
  tb_trk_irq_change irq_changes[$];

  // Hardware resets: rst_ni low from traffic cycle reset_cycles[i] for reset_lengths[i] cycles
  longint reset_cycles[$];
  int reset_lengths[$];

  // Link and marker inputs by traffic cycle
  bit marker[];
  logic [XID_W-1:0] marker_xid[];
  logic [NUM_LANES-1:0] link_valid[];
  logic [NUM_LANES-1:0] link_sof[];
  logic [NUM_LANES*LANE_W-1:0] link_data[];

  function new(string dir);
    this.dir = dir;
  endfunction

  function bit load();
    return load_meta() && load_ops("setup.txt", setup_ops) && load_ops("final.txt", final_ops) &&
        load_traffic() && load_expect() && load_resets() && load_timed() && load_irq() &&
        load_cuts();
  endfunction

  // Traffic cycle in which the final host operations start, after the timed soft reset that stops
  // the frames
  function longint final_cycle();
    return final_start;
  endfunction

  // Upper bound on the run, generous for every host operation
  function longint cycle_bound();
    longint bound = INITIAL_RESET_CYCLES + final_cycle() + 1000;
    foreach (setup_ops[i]) bound += setup_ops[i].kind == TRK_PAUSE ? setup_ops[i].cycles : 100;
    foreach (final_ops[i]) bound += final_ops[i].kind == TRK_PAUSE ? final_ops[i].cycles : 100;
    return bound;
  endfunction

  local function bit meta_int(string key, output int value);
    if (!meta.exists(key)) begin
      report_error($sformatf("%s/meta.txt: no '%s'", dir, key));
      return 0;
    end
    if (!parse_dec(meta[key], value)) begin
      report_error($sformatf("%s/meta.txt: bad %s '%s'", dir, key, meta[key]));
      return 0;
    end
    return 1;
  endfunction

  // meta.txt
  local function bit load_meta();
    tb_text_file file = new({dir, "/meta.txt"});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      if (words.size() != 2) begin
        file.error("expected '<key> <value>'");
        continue;
      end
      if (meta.exists(words[0])) file.error($sformatf("repeated key %s", words[0]));
      meta[words[0]] = words[1];
    end
    file.close();

    void'(meta_int("cycles", cycles));
    void'(meta_int("frames", frames));
    void'(meta_int("latency", latency));
    void'(meta_int("rx_offset", rx_offset));
    void'(meta_int("irq_until", irq_until));
    void'(meta_int("final", final_start));
    if (meta.exists("name") && meta["name"] != case_name)
      report_info($sformatf("meta.txt names the case %s", meta["name"]));
    if (cycles < 0 || frames < 0) report_error($sformatf("%s/meta.txt: negative count", dir));
    if (final_start < cycles) report_error($sformatf("%s/meta.txt: final before the traffic ends", dir));
    return error_count == 0;
  endfunction

  // setup.txt and final.txt
  local function bit load_ops(string name, ref tb_trk_op ops[$]);
    tb_text_file file = new({dir, "/", name});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      tb_trk_op op = new();
      logic [63:0] hex[4];
      bit ok = 1;
      op.path = file.path;
      op.line_number = file.line_number;
      op.text = words[0];
      for (int i = 1; i < words.size(); i++) op.text = {op.text, " ", words[i]};

      case (words[0])
        "W": begin
          op.kind = TRK_WRITE;
          if (words.size() != 4) ok = 0;
          else for (int i = 0; i < 3; i++) ok &= parse_hex(words[1+i], hex[i]);
          if (ok && (hex[0] > 16'hFFFF || hex[1] > 32'hFFFF_FFFF || hex[2] > 3)) ok = 0;
          if (!ok) file.error("expected 'W <addr> <data> <resp>'");
          op.addr = hex[0][15:0];
          op.data = hex[1][31:0];
          op.mask = '1;
          op.resp = hex[2][1:0];
        end
        "R": begin
          op.kind = TRK_READ;
          if (words.size() != 5) ok = 0;
          else for (int i = 0; i < 4; i++) ok &= parse_hex(words[1+i], hex[i]);
          if (ok && (hex[0] > 16'hFFFF || hex[1] > 32'hFFFF_FFFF || hex[2] > 32'hFFFF_FFFF ||
                     hex[3] > 3))
            ok = 0;
          if (!ok) file.error("expected 'R <addr> <data> <mask> <resp>'");
          op.addr = hex[0][15:0];
          op.data = hex[1][31:0];
          op.mask = hex[2][31:0];
          op.resp = hex[3][1:0];
        end
        "P": begin
          op.kind = TRK_PAUSE;
          if (words.size() != 2 || !parse_dec(words[1], op.cycles) || op.cycles < 0)
            file.error("expected 'P <cycles>'");
        end
        default: file.error($sformatf("unknown operation '%s'", words[0]));
      endcase
      ops.push_back(op);
    end
    file.close();
    return error_count == 0;
  endfunction

  // traffic.txt
  local function bit load_traffic();
    tb_text_file file = new({dir, "/traffic.txt"});
    string words[$];
    int line = 0;
    if (!file.open()) return 0;

    marker = new[cycles];
    marker_xid = new[cycles];
    link_valid = new[cycles];
    link_sof = new[cycles];
    link_data = new[cycles];

    while (file.next(
        words
    )) begin
      logic [63:0] hex;
      bit ok = words.size() == 4 + NUM_LANES;
      if (line >= cycles) begin
        line++;
        continue;
      end
      if (ok) begin
        ok = (words[0] == "0" || words[0] == "1") && words[1].len() == 3 && words[2].len() == 4 &&
            words[3].len() == 4;
        marker[line] = words[0] == "1";
        ok &= parse_hex(words[1], hex);
        marker_xid[line] = hex[XID_W-1:0];
        ok &= parse_hex(words[2], hex);
        link_valid[line] = hex[NUM_LANES-1:0];
        ok &= parse_hex(words[3], hex);
        link_sof[line] = hex[NUM_LANES-1:0];
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          ok &= words[4+lane].len() == 16 && parse_hex(words[4+lane], hex);
          link_data[line][lane*LANE_W+:LANE_W] = hex;
        end
      end
      if (!ok) begin
        file.error("expected '<marker> <xid> <valid> <sof> <d0> ... <d15>'");
        break;
      end
      line++;
    end
    file.close();
    if (line != cycles)
      report_error($sformatf("%s/traffic.txt: %0d lines, meta.txt says %0d", dir, line, cycles));
    return error_count == 0;
  endfunction

  // expect.txt
  local function bit load_expect();
    tb_text_file file = new({dir, "/expect.txt"});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      tb_trk_frame frame = new();
      int cycle;
      bit ok = words.size() == 1 + OUT_LANES * FRAME_WORDS && parse_dec(words[0], cycle) &&
          cycle >= 0;
      frame.line_number = file.line_number;
      frame.cycle = cycle;
      for (int lane = 0; ok && lane < OUT_LANES; lane++)
      for (int w = 0; w < FRAME_WORDS; w++) begin
        logic [63:0] hex;
        ok &= words[1+lane*FRAME_WORDS+w].len() == 16 && parse_hex(words[1+lane*FRAME_WORDS+w], hex);
        frame.words[lane][w] = hex;
      end
      if (!ok) begin
        file.error("expected '<cycle> <lane 0 words 0..10> <lane 1 words 0..10>'");
        break;
      end
      if (expects.size() > 0 && frame.cycle < expects[$].cycle + FRAME_WORDS)
        file.error("frame overlaps the one before");
      expects.push_back(frame);
    end
    file.close();
    if (expects.size() != frames)
      report_error($sformatf(
                   "%s/expect.txt: %0d frames, meta.txt says %0d", dir, expects.size(), frames));
    return error_count == 0;
  endfunction

  // timed.txt, present exactly when meta.txt counts its lines
  local function bit load_timed();
    tb_text_file file;
    string words[$];
    int count;
    int fd;

    if (!meta.exists("timed")) begin
      fd = $fopen({dir, "/timed.txt"}, "r");
      if (fd != 0) begin
        $fclose(fd);
        report_error($sformatf("%s/timed.txt exists, but meta.txt has no 'timed'", dir));
      end
      return error_count == 0;
    end
    if (!meta_int("timed", count)) return 0;

    file = new({dir, "/timed.txt"});
    if (!file.open()) return 0;
    while (file.next(
        words
    )) begin
      tb_trk_timed_op op = new();
      logic [63:0] hex[4];
      int number[3];
      bit write = words.size() == 7 && words[3] == "W";
      bit ok = write || (words.size() == 8 && words[3] == "R");
      op.path = file.path;
      op.line_number = file.line_number;
      op.text = words[0];
      for (int i = 1; i < words.size(); i++) op.text = {op.text, " ", words[i]};

      if (ok && words[2].len() > 2 && words[2].substr(0, 1) == "<=") begin
        op.respond_bound = 1;
        words[2] = words[2].substr(2, words[2].len() - 1);
      end
      // An access cut by a hardware reset gives the cycle in which rst_ni falls
      if (ok && words[2] == "-") begin
        op.cut   = 1;
        words[2] = "0";
      end
      for (int i = 0; ok && i < 3; i++) ok &= parse_dec(words[i], number[i]);
      for (int i = 0; ok && i < words.size() - 4; i++) ok &= parse_hex(words[4+i], hex[i]);
      if (ok) begin
        op.kind = write ? TRK_WRITE : TRK_READ;
        op.at = number[0];
        op.accept = number[1];
        op.respond = op.cut ? reset_after(number[1]) : number[2];
        op.addr = hex[0][15:0];
        op.data = hex[1][31:0];
        op.mask = write ? '1 : hex[2][31:0];
        op.resp = write ? hex[2][1:0] : hex[3][1:0];
        ok = op.at >= 0 && op.accept >= op.at && op.respond > op.accept && hex[0] <= 16'hFFFF &&
            hex[1] <= 32'hFFFF_FFFF && hex[2] <= 32'hFFFF_FFFF && (write ? hex[2] : hex[3]) <= 3;
      end
      if (!ok) begin
        file.error({"expected '<cycle> <accept> <respond|<=bound> W <addr> <data> <resp>' or ",
                    "'<cycle> <accept> <respond> R <addr> <data> <mask> <resp>'"});
        break;
      end
      if (timed_ops.size() > 0 && op.at <= timed_ops[$].respond)
        file.error("presented before the access above is answered");
      if (op.respond >= final_cycle())
        file.error($sformatf("answered after the final operations start in traffic cycle %0d",
                             final_cycle()));
      timed_ops.push_back(op);
    end
    file.close();
    if (timed_ops.size() != count)
      report_error($sformatf(
                   "%s/timed.txt: %0d accesses, meta.txt says %0d", dir, timed_ops.size(), count));
    return error_count == 0;
  endfunction

  // irq.txt, one line wherever the expected irq_o changes, the first in traffic cycle 0
  local function bit load_irq();
    tb_text_file file = new({dir, "/irq.txt"});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      tb_trk_irq_change change = new();
      logic [63:0] hex[2];
      int cycle;
      bit ok = words.size() == 4 && parse_dec(words[0], cycle) && (words[1] == "0" || words[1] == "1") &&
          parse_hex(words[2], hex[0]) && parse_hex(words[3], hex[1]);
      change.line_number = file.line_number;
      change.cycle = cycle;
      change.level = words.size() > 1 && words[1] == "1";
      change.status = hex[0][31:0];
      change.enable = hex[1][31:0];
      if (!ok) begin
        file.error("expected '<cycle> <irq> <status> <enable>'");
        break;
      end
      if (irq_changes.size() == 0 ? cycle != 0 : cycle <= irq_changes[$].cycle)
        file.error("changes must start in traffic cycle 0 and rise in cycle");
      irq_changes.push_back(change);
    end
    file.close();
    if (irq_changes.size() == 0) report_error($sformatf("%s/irq.txt: no lines", dir));
    if (irq_until > final_cycle())
      report_error($sformatf("%s/meta.txt: irq_until %0d is after the final operations start in %0d", dir,
                             irq_until, final_cycle()));
    return error_count == 0;
  endfunction

  // cuts.txt, present exactly when meta.txt counts its lines: '<cycle> <words>' for a frame
  // whose later words a reset discards
  local function bit load_cuts();
    tb_text_file file;
    string words[$];
    int count;
    int seen = 0;
    if (!meta.exists("cuts")) return 1;
    if (!meta_int("cuts", count)) return 0;

    file = new({dir, "/cuts.txt"});
    if (!file.open()) return 0;
    while (file.next(
        words
    )) begin
      int cycle;
      int shown;
      bit found = 0;
      if (words.size() != 2 || !parse_dec(words[0], cycle) || !parse_dec(words[1], shown) ||
          shown < 1 || shown >= FRAME_WORDS) begin
        file.error("expected '<cycle> <words shown, 1 to 10>'");
        break;
      end
      foreach (expects[i])
      if (expects[i].cycle == cycle) begin
        expects[i].shown = shown;
        found = 1;
      end
      if (!found) file.error($sformatf("no frame of expect.txt starts in traffic cycle %0d", cycle));
      seen++;
    end
    file.close();
    if (seen != count)
      report_error($sformatf("%s/cuts.txt: %0d lines, meta.txt says %0d", dir, seen, count));
    return error_count == 0;
  endfunction

  // resets.txt, present exactly when meta.txt counts its lines: '<cycle> <cycles low>'
  // First cycle with rst_ni low after cycle, or -1
  local function longint reset_after(longint cycle);
    foreach (reset_cycles[i]) if (reset_cycles[i] > cycle) return reset_cycles[i];
    return -1;
  endfunction

  local function bit load_resets();
    tb_text_file file;
    string words[$];
    int count;
    if (!meta.exists("resets")) return 1;
    if (!meta_int("resets", count)) return 0;

    file = new({dir, "/resets.txt"});
    if (!file.open()) return 0;
    while (file.next(
        words
    )) begin
      int cycle;
      int length;
      if (words.size() != 2 || !parse_dec(words[0], cycle) || !parse_dec(words[1], length) ||
          length < 1 || (reset_cycles.size() > 0 && cycle <= reset_cycles[$] + reset_lengths[$])) begin
        file.error("expected '<cycle> <cycles low>', in order and apart");
        break;
      end
      reset_cycles.push_back(cycle);
      reset_lengths.push_back(length);
    end
    file.close();
    if (reset_cycles.size() != count)
      report_error($sformatf(
                   "%s/resets.txt: %0d lines, meta.txt says %0d", dir, reset_cycles.size(), count));
    return error_count == 0;
  endfunction

endclass
