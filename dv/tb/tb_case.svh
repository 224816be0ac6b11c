// Test case as written by the reference model, with its stream, host operations and decisions

// A further frame start on one lane, offset cycles from M + R of its slot
class tb_extra_frame;
  int lane;
  int offset;
  bit xid_flip;
  bit crc_flip;
  logic [FRAME_WORDS-1:0] valid;
  logic [OBJ_W-1:0] field[FRAME_WORDS];
endclass

class tb_slot;
  int slot;
  logic [XID_W-1:0] true_xid;
  int marker_kind;
  logic [XID_W-1:0] marker_xid;
  logic [NUM_VETO-1:0] veto;
  int shift;
  int skew[NUM_LANES];
  int fault[NUM_LANES];
  logic [OBJ_W-1:0] field[NUM_LANES][FRAME_WORDS];
  bit lane_seen[NUM_LANES];
  tb_extra_frame extra[$];
endclass

typedef enum int {
  OP_WRITE,
  OP_READ,
  OP_HRST,
  OP_SETUP_END,
  OP_END
} op_kind_e;

localparam int SLOT_SETUP = -1;
localparam int SLOT_UNTIMED = -2;
// Presented in the cycle after the previous response, which is taken at once
localparam int SLOT_PROMPT = -3;
// A read presented the phase field's count of cycles after the write before it, 0 for the same
// cycle
localparam int SLOT_WITH = -4;
// A hardware reset whose first low cycle is the phase field's count of cycles after the write
// before it is accepted
localparam int SLOT_AFTER = -5;

class tb_axi_op extends tb_bus_op;
  int slot;
  int phase;
  op_kind_e kind;
  int cycles;

  virtual function bit prompt();
    return slot == SLOT_PROMPT;
  endfunction
endclass

typedef enum int {
  ANCHOR_M0,
  ANCHOR_ACCEPT,
  ANCHOR_RESPONSE
} irq_anchor_e;

// One change of IRQ_STATUS and IRQ_ENABLE, counted from M_0, from the cycle an operation is
// accepted or from the cycle its response is presented
class tb_irq_change;
  int line_number;
  irq_anchor_e anchor;
  int op_line;
  longint cycle;
  logic [AXI_DATA_W-1:0] status;
  logic [AXI_DATA_W-1:0] enable;
endclass

class tb_expect;
  int slot;
  logic [DEC_WORD_W-1:0] word;
  logic [MON_W-1:0] mon[MON_BEATS];
  int beats;
endclass

// Model facts of one released crossing, from cover.txt
class tb_cover_record;
  int mode;
  int order;
  int classes;
  int leaf_levels;
  int depths;
  int windows;
  int candidates;
  int passed;
  int spy_causes;
  int rate_end;
  int partner;
endclass

class tb_case;
  string dir;
  int rx_offset;
  int latency;
  int num_slots;
  tb_slot slots[$];
  tb_axi_op ops[$];
  tb_expect expects[$];
  tb_irq_change irq_changes[$];
  tb_axi_op op_at_line[int];
  tb_cover_record cover_at[int];

  // First marker cycle, chosen by the host at SETUP_END
  longint m0 = -1;

  function new(string dir);
    this.dir = dir;
  endfunction

  function longint marker_cycle(int slot);
    return m0 + marker_offset(slot);
  endfunction

  // Marker cycle relative to M_0, past the last slot as if the stream went on
  function longint marker_offset(int slot);
    int last = (slot < num_slots) ? slot : num_slots - 1;
    return longint'(SLOT_CYCLES) * slot + ((last >= 0 && last < slots.size()) ? slots[last].shift : 0);
  endfunction

  // Slot whose marker is the latest at or before a cycle relative to M_0, or -1
  function int slot_at(longint relative, output longint phase);
    int slot;
    phase = -1;
    if (relative < 0 || num_slots == 0) return -1;
    slot = int'(relative / SLOT_CYCLES);
    if (slot >= num_slots) slot = num_slots - 1;
    while (slot > 0 && marker_offset(slot) > relative) slot--;
    if (marker_offset(slot) > relative) return -1;
    phase = relative - marker_offset(slot);
    return slot;
  endfunction

  function longint t0_cycle(int slot);
    return marker_cycle(slot) + rx_offset + FRAME_WORDS - 1;
  endfunction

  function longint decision_cycle(int slot);
    return t0_cycle(slot) + latency;
  endfunction

  function bit load();
    return load_regs() && load_xings() && load_axi() && load_expect() && load_irq() && load_cover();
  endfunction

  // regs.txt, which every chip of a pair must agree on
  local function bit load_regs();
    tb_text_file file = new({dir, "/regs.txt"});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      logic [63:0] hex;
      if (words.size() != 2 || !parse_hex(words[1], hex)) begin
        file.error("expected '<name> <address>'");
        continue;
      end
      if (register_at.exists(words[0]) && register_at[words[0]] != hex[AXI_ADDR_W-1:0])
        file.error($sformatf("%s moved", words[0]));
      register_at[words[0]] = hex[AXI_ADDR_W-1:0];
    end
    file.close();
    if (file.line_number == 0) file.error("empty");
    return error_count == 0;
  endfunction

  // xings.txt
  local function bit load_xings();
    tb_text_file file = new({dir, "/xings.txt"});
    string words[$];
    bit header_seen = 0;
    tb_slot current;
    int lanes_left = 0;
    int shift = 0;
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin

      if (!header_seen) begin
        if (words[0] != "H" || words.size() != 4 || !parse_dec(
                words[1], rx_offset
            ) || !parse_dec(
                words[2], latency
            ) || !parse_dec(
                words[3], num_slots
            )) begin
          file.error("expected 'H <rx_offset> <latency> <num_slots>'");
          file.close();
          return 0;
        end
        if (rx_offset < RX_OFFSET_MIN || rx_offset > RX_OFFSET_MAX)
          file.error($sformatf("rx_offset %0d out of range", rx_offset));
        if (latency < L_MIN || latency > L_MAX)
          file.error($sformatf("latency %0d out of range", latency));
        header_seen = 1;

      end else if (words[0] == "S") begin
        logic [63:0] hex;
        if (lanes_left != 0) file.error("slot record with lane lines missing");
        if (words.size() != 6) begin
          file.error("expected 'S <slot> <true_xid> <kind> <marker_xid> <veto>'");
          break;
        end
        current = new();
        if (!parse_dec(words[1], current.slot) || current.slot != slots.size())
          file.error($sformatf("slot %s out of order", words[1]));
        if (!parse_hex(words[2], hex)) file.error("bad true_xid");
        current.true_xid = hex[XID_W-1:0];
        if (!parse_dec(
                words[3], current.marker_kind
            ) || current.marker_kind < 0 || current.marker_kind >= int'(NUM_MARKER_KINDS))
          file.error("bad marker_kind");
        if (!parse_hex(words[4], hex)) file.error("bad marker_xid");
        current.marker_xid = hex[XID_W-1:0];
        if (!parse_hex(words[5], hex)) file.error("bad veto");
        current.veto  = hex[NUM_VETO-1:0];
        current.shift = shift;
        slots.push_back(current);
        lanes_left = NUM_LANES;

      end else if (words[0] == "P") begin
        if (lanes_left != 0 || words.size() != 2 || !parse_dec(
                words[1], shift
            ) || shift < 0 || shift >= int'(SLOT_CYCLES))
          file.error("expected 'P <marker shift>' between slots");

      end else if (words[0] == "L") begin
        int lane;
        logic [63:0] hex;
        if (lanes_left == 0 || words.size() != 4 + FRAME_WORDS) begin
          file.error("unexpected or malformed lane line");
          break;
        end
        if (!parse_dec(
                words[1], lane
            ) || lane < 0 || lane >= int'(NUM_LANES) || current.lane_seen[lane]) begin
          file.error($sformatf("bad or repeated lane %s", words[1]));
          break;
        end
        current.lane_seen[lane] = 1;
        if (!parse_dec(
                words[2], current.skew[lane]
            ) || current.skew[lane] < 0 || current.skew[lane] > int'(SLIP_MAX))
          file.error("bad skew");
        if (!parse_dec(
                words[3], current.fault[lane]
            ) || current.fault[lane] < 0 || current.fault[lane] >= int'(NUM_FAULTS))
          file.error("bad fault");
        for (int w = 0; w < FRAME_WORDS; w++) begin
          if (!parse_hex(words[4+w], hex) || hex[63:OBJ_W] != 0)
            file.error($sformatf("bad word w%0d", w));
          current.field[lane][w] = hex[OBJ_W-1:0];
        end
        lanes_left--;

      end else if (words[0] == "E") begin
        tb_extra_frame extra = new();
        logic [63:0] hex;
        if (current == null || lanes_left != 0 || words.size() != 6 + FRAME_WORDS) begin
          file.error("expected 'E <lane> <offset> <xid> <crc> <valid> <words>' after lanes");
          break;
        end
        if (!parse_dec(words[1], extra.lane) || extra.lane < 0 || extra.lane >= int'(NUM_LANES))
          file.error("bad extra frame lane");
        if (!parse_dec(words[2], extra.offset) || extra.offset < -9 || extra.offset > 1)
          file.error("bad extra frame offset");
        if (!parse_hex(words[3], hex)) file.error("bad extra frame xid flag");
        extra.xid_flip = hex[0];
        if (!parse_hex(words[4], hex)) file.error("bad extra frame crc flag");
        extra.crc_flip = hex[0];
        if (!parse_hex(words[5], hex) || !hex[0]) file.error("bad extra frame valid mask");
        extra.valid = hex[FRAME_WORDS-1:0];
        for (int w = 0; w < FRAME_WORDS; w++) begin
          if (!parse_hex(words[6+w], hex) || hex[63:OBJ_W] != 0)
            file.error($sformatf("bad extra frame word w%0d", w));
          extra.field[w] = hex[OBJ_W-1:0];
        end
        current.extra.push_back(extra);

      end else begin
        file.error($sformatf("unknown record '%s'", words[0]));
        break;
      end
    end
    file.close();

    if (!header_seen) file.error("no header line");
    if (lanes_left != 0) file.error("last slot has lane lines missing");
    if (slots.size() != num_slots)
      file.error($sformatf("header says %0d slots, file has %0d", num_slots, slots.size()));
    return error_count == 0;
  endfunction

  // axi.txt
  local function bit load_axi();
    tb_text_file file = new({dir, "/axi.txt"});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      tb_axi_op op;
      logic [63:0] hex;
      int arguments;
      if (words.size() < 3) begin
        file.error("expected '<slot> <phase> <op> <args>'");
        continue;
      end

      op = new();
      op.line_number = file.line_number;
      op.text = words[0];
      for (int i = 1; i < words.size(); i++) op.text = {op.text, " ", words[i]};
      if (words[0] == "*") op.slot = SLOT_UNTIMED;
      else if (words[0] == "+") op.slot = SLOT_PROMPT;
      else if (words[0] == "&") op.slot = SLOT_WITH;
      else if (words[0] == "^") op.slot = SLOT_AFTER;
      else if (!parse_dec(words[0], op.slot) || op.slot < SLOT_SETUP) file.error("bad slot");
      if (op.slot >= 0 || op.slot == SLOT_AFTER || op.slot == SLOT_WITH) begin
        if (!parse_dec(words[1], op.phase) || op.phase < 0 || op.phase >= 2 * int'(SLOT_CYCLES))
          file.error("bad phase");
      end

      arguments = words.size() - 3;
      case (words[2])
        "W": begin
          op.kind = OP_WRITE;
          if (arguments != 3) file.error("W takes <addr> <data> <resp>");
          else begin
            if (!parse_hex(words[3], hex)) file.error("bad address");
            op.addr = hex[AXI_ADDR_W-1:0];
            if (!parse_hex(words[4], hex)) file.error("bad data");
            op.data = hex[AXI_DATA_W-1:0];
            if (!parse_hex(words[5], hex)) file.error("bad resp");
            op.resp = hex[1:0];
          end
        end
        "R": begin
          op.kind = OP_READ;
          if (arguments != 4) file.error("R takes <addr> <data> <mask> <resp>");
          else begin
            if (!parse_hex(words[3], hex)) file.error("bad address");
            op.addr = hex[AXI_ADDR_W-1:0];
            if (!parse_hex(words[4], hex)) file.error("bad data");
            op.data = hex[AXI_DATA_W-1:0];
            if (!parse_hex(words[5], hex)) file.error("bad mask");
            op.mask = hex[AXI_DATA_W-1:0];
            if (!parse_hex(words[6], hex)) file.error("bad resp");
            op.resp = hex[1:0];
          end
        end
        "HRST": begin
          op.kind = OP_HRST;
          if (arguments != 1 || !parse_dec(words[3], op.cycles) || op.cycles < 1)
            file.error("HRST takes <cycles>");
        end
        "SETUP_END": op.kind = OP_SETUP_END;
        "END": op.kind = OP_END;
        default: file.error($sformatf("unknown op '%s'", words[2]));
      endcase
      if (op.slot == SLOT_WITH &&
          (op.kind != OP_READ || ops.size() == 0 || ops[ops.size()-1].kind != OP_WRITE))
        file.error("'&' takes a read after a write");
      if (op.slot == SLOT_AFTER && (op.kind != OP_HRST || op.phase < 1 || ops.size() == 0 ||
                                    !(ops[ops.size()-1].kind inside {OP_WRITE, OP_READ}) ||
                                    ops[ops.size()-1].slot < 0))
        file.error("'^' takes a hardware reset at least one cycle after a timed write or read");
      ops.push_back(op);
      op_at_line[file.line_number] = op;
    end
    file.close();

    if (ops.size() == 0 || ops[ops.size()-1].kind != OP_END)
      file.error("last operation is not END");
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
      tb_expect entry;
      logic [63:0] hex;
      if (words.size() != 2 + MON_BEATS && words.size() != 3 + MON_BEATS) begin
        file.error("expected '<slot> <dec_word> <mon0> <mon1> <mon2> [<beats sent>]'");
        continue;
      end
      entry = new();
      entry.beats = MON_BEATS;
      // A reset cuts the monitoring record after the beats given
      if (words.size() == 3 + MON_BEATS && (!parse_dec(
              words[2+MON_BEATS], entry.beats
          ) || entry.beats < 1 || entry.beats >= MON_BEATS))
        file.error("bad count of monitoring beats");
      if (!parse_dec(words[0], entry.slot) || entry.slot < 0) file.error("bad slot");
      if (expects.size() > 0 && entry.slot <= expects[expects.size()-1].slot)
        file.error("slots not in increasing order");
      if (!parse_hex(words[1], hex) || hex[63:DEC_WORD_W] != 0) file.error("bad decision word");
      entry.word = hex[DEC_WORD_W-1:0];
      for (int beat = 0; beat < MON_BEATS; beat++) begin
        if (!parse_hex(words[2+beat], hex)) file.error("bad monitoring beat");
        entry.mon[beat] = hex;
      end
      expects.push_back(entry);
    end
    file.close();
    return error_count == 0;
  endfunction

  // irq.txt
  local function bit load_irq();
    tb_text_file file = new({dir, "/irq.txt"});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      tb_irq_change change;
      logic [63:0] hex;
      int number;
      change = new();
      change.line_number = file.line_number;
      if (words[0] == "I" && words.size() == 4) begin
        change.anchor  = ANCHOR_M0;
        change.op_line = 0;
        if (!parse_dec(words[1], number)) file.error("bad cycle");
        change.cycle = number;
      end else if ((words[0] == "O" || words[0] == "R") && words.size() == 5) begin
        change.anchor = (words[0] == "O") ? ANCHOR_ACCEPT : ANCHOR_RESPONSE;
        if (!parse_dec(words[1], change.op_line) || !op_at_line.exists(change.op_line))
          file.error("no such operation");
        if (!parse_dec(words[2], number) || number < 0) file.error("bad offset");
        change.cycle = number;
        words.delete(1);
      end else begin
        file.error(
            "expected 'I <cycle> <status> <enable>' or 'O|R <line> <offset> <status> <enable>'");
        continue;
      end
      if (!parse_hex(words[2], hex) || hex[63:AXI_DATA_W] != 0) file.error("bad status");
      change.status = hex[AXI_DATA_W-1:0];
      if (!parse_hex(words[3], hex) || hex[63:AXI_DATA_W] != 0) file.error("bad enable");
      change.enable = hex[AXI_DATA_W-1:0];
      irq_changes.push_back(change);
    end
    file.close();
    return error_count == 0;
  endfunction

  // cover.txt
  local function bit load_cover();
    tb_text_file file = new({dir, "/cover.txt"});
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      tb_cover_record record;
      logic [63:0] hex[6];
      int slot;
      bit ok;
      if (words[0] != "D" || words.size() != 13) begin
        file.error("expected 'D <slot>' and 11 fields");
        continue;
      end
      record = new();
      ok = parse_dec(words[1], slot) && parse_dec(words[2], record.mode) &&
          parse_dec(words[3], record.order) && parse_dec(words[4], record.classes) &&
          parse_dec(words[11], record.rate_end) && parse_dec(words[12], record.partner);
      for (int i = 0; i < 6; i++) ok &= parse_hex(words[5+i], hex[i]);
      if (!ok || cover_at.exists(slot)) begin
        file.error("bad or repeated record");
        continue;
      end
      record.leaf_levels = int'(hex[0]);
      record.depths = int'(hex[1]);
      record.windows = int'(hex[2]);
      record.candidates = int'(hex[3]);
      record.passed = int'(hex[4]);
      record.spy_causes = int'(hex[5]);
      cover_at[slot] = record;
    end
    file.close();
    if (cover_at.num() != expects.size())
      file.error($sformatf("%0d records for %0d decisions", cover_at.num(), expects.size()));
    return error_count == 0;
  endfunction

  // Upper bound on the run, generous for every AXI operation
  function longint cycle_bound();
    longint bound = 2000;
    int last_slot = num_slots;
    foreach (ops[i]) begin
      bound += 200;
      if (ops[i].kind == OP_HRST) bound += ops[i].cycles;
      if (ops[i].slot > last_slot) last_slot = ops[i].slot;
    end
    foreach (expects[i]) if (expects[i].slot > last_slot) last_slot = expects[i].slot;
    bound += longint'(SLOT_CYCLES) * (last_slot + 4) + rx_offset + latency + 64;
    return bound;
  endfunction

endclass
