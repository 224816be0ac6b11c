// Per-lane link frames with skew and faults, and random data while idle

class tb_link_source;
  // Cells kept ahead of M_0, enough for an early frame of slot 0
  localparam int LEAD = 16;

  virtual tb_bdt_if vif;
  tb_case cs;
  tb_cover coverage;

  int length;
  logic [LANE_W-1:0] cell_word[];
  bit cell_valid[];
  bit cell_sof[];
  int cell_slot[];
  int cell_index[];

  // Cycle of word 10 relative to M_0 per slot and lane, -1 when never sent
  longint last_word[];

  function new(virtual tb_bdt_if vif, tb_case cs, tb_cover coverage);
    this.vif = vif;
    this.cs = cs;
    this.coverage = coverage;
  endfunction

  function int frame_start(int slot, int lane);
    tb_slot record = cs.slots[slot];
    int offset;
    case (record.fault[lane])
      FAULT_LATE: offset = cs.rx_offset + 1;
      FAULT_EARLY: offset = cs.rx_offset - 9;
      default: offset = cs.rx_offset - record.skew[lane];
    endcase
    return int'(cs.marker_offset(slot)) + offset;
  endfunction

  local function void place_frame(int slot, int lane);
    tb_slot record = cs.slots[slot];
    logic [LANE_W-1:0] words[FRAME_WORDS];
    logic [XID_W-1:0] frame_xid = record.true_xid;
    int fault = record.fault[lane];

    if (fault == FAULT_XID) frame_xid ^= XID_W'(1);
    build_words(lane, frame_xid, record.field[lane], fault == FAULT_CRC, words);
    place_words(lane, frame_start(slot, lane), words, '1, fault == FAULT_LENGTH, slot);
  endfunction

  local function void place_extra(int slot, tb_extra_frame extra);
    logic [LANE_W-1:0] words[FRAME_WORDS];
    logic [XID_W-1:0] frame_xid = cs.slots[slot].true_xid;
    int start = int'(cs.marker_offset(slot)) + cs.rx_offset + extra.offset;

    if (extra.xid_flip) frame_xid ^= XID_W'(1);
    build_words(extra.lane, frame_xid, extra.field, extra.crc_flip, words);
    // Extra frames stay out of the latency measurement
    place_words(extra.lane, start, words, extra.valid, 0, -1);
  endfunction

  local function void build_words(int lane, logic [XID_W-1:0] frame_xid,
                                  logic [OBJ_W-1:0] field[FRAME_WORDS], bit bad_crc,
                                  output logic [LANE_W-1:0] words[FRAME_WORDS]);
    logic [CRC_W-1:0] crc;
    for (int w = 0; w < FRAME_WORDS; w++) begin
      logic [CTRL_W-1:0] control = {4'(lane), (w == 0) ? frame_xid : XID_W'(0)};
      words[w] = {control, field[w]};
    end
    crc = crc16_frame(words);
    if (bad_crc) crc[0] = ~crc[0];
    words[FRAME_WORDS-1][LANE_W-1-:CTRL_W] = crc;
  endfunction

  local function void place_words(int lane, int frame_start, logic [LANE_W-1:0] words[FRAME_WORDS],
                                  logic [FRAME_WORDS-1:0] valid, bit length_gap, int slot);
    int start = frame_start + LEAD;
    int base = lane * length;

    // A later frame takes the lane from its start on, so cut the earlier one
    for (int i = start; i < start + FRAME_WORDS + 1; i++) begin
      if (!cell_valid[base+i]) continue;
      cell_valid[base+i] = 0;
      cell_sof[base+i]   = 0;
      cell_slot[base+i]  = -1;
    end

    for (int w = 0; w < FRAME_WORDS; w++) begin
      int index = start + w;
      if (!valid[w]) continue;
      if (length_gap && w > 5) index++;
      cell_word[base+index]  = words[w];
      cell_valid[base+index] = 1;
      cell_sof[base+index]   = w == 0;
      cell_slot[base+index]  = slot;
      cell_index[base+index] = w;
    end
  endfunction

  // Random words, valids and frame starts over the frame's cycles, for playback to hide
  local function void place_garbage(int slot, int lane);
    int start = frame_start(slot, lane) + LEAD;
    int base = lane * length;

    for (int i = start; i < start + FRAME_WORDS; i++) begin
      cell_word[base+i]  = {$urandom, $urandom};
      cell_valid[base+i] = 1'($urandom_range(1, 0));
      cell_sof[base+i]   = cell_valid[base+i] && $urandom_range(3, 0) == 0;
      cell_slot[base+i]  = -1;
      cell_index[base+i] = -1;
    end
  endfunction

  function void build();
    length = SLOT_CYCLES * (cs.num_slots + 1) + cs.rx_offset + FRAME_WORDS + 2 + 2 * LEAD;
    cell_word = new[NUM_LANES * length];
    cell_valid = new[NUM_LANES * length];
    cell_sof = new[NUM_LANES * length];
    cell_slot = new[NUM_LANES * length];
    cell_index = new[NUM_LANES * length];
    last_word = new[NUM_LANES * cs.num_slots];
    foreach (cell_slot[i]) cell_slot[i] = -1;
    foreach (last_word[i]) last_word[i] = -1;

    // Frame starts rise with the slot number on every lane, so slot order is start order.
    // The extra frames of a slot lie between M + R - 9 and M + R + 1 as well, and go in
    // with its own frame in start order.
    for (int slot = 0; slot < cs.num_slots; slot++)
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int fault = cs.slots[slot].fault[lane];
      bit own = fault != FAULT_MISSING && fault != FAULT_GARBAGE;
      int own_start = frame_start(slot, lane);
      if (fault == FAULT_GARBAGE) place_garbage(slot, lane);
      foreach (cs.slots[slot].extra[i]) begin
        tb_extra_frame extra = cs.slots[slot].extra[i];
        if (extra.lane != lane) continue;
        if (own && int'(cs.marker_offset(slot)) + cs.rx_offset + extra.offset > own_start) begin
          place_frame(slot, lane);
          own = 0;
        end
        place_extra(slot, extra);
      end
      if (own) place_frame(slot, lane);
    end

    for (int lane = 0; lane < NUM_LANES; lane++)
    for (int i = 0; i < length; i++) begin
      int position = lane * length + i;
      if (cell_valid[position] && cell_index[position] == FRAME_WORDS - 1)
        last_word[cell_slot[position]*NUM_LANES+lane] = i - LEAD;
    end
  endfunction

  task run();
    forever begin
      logic [NUM_LANES*LANE_W-1:0] data;
      logic [NUM_LANES-1:0] valid = '0;
      logic [NUM_LANES-1:0] sof = '0;
      longint relative;
      longint phase;
      tb_slot record;
      int slot;
      relative = (cs.m0 >= 0) ? now_cycle - cs.m0 : -longint'(LEAD) - 1;

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int index = lane * length + int'(relative) + LEAD;
        bit in_range = relative >= -longint'(LEAD) && relative < longint'(length - LEAD);
        data[lane*LANE_W+:LANE_W] = {$urandom, $urandom};
        if (in_range) begin
          if (cell_valid[index]) begin
            data[lane*LANE_W+:LANE_W] = cell_word[index];
            valid[lane] = 1;
            sof[lane] = cell_sof[index];
          end
        end
      end
      vif.link_data_i = data;
      vif.link_valid_i = valid;
      vif.link_sof_i = sof;

      slot = cs.slot_at(relative, phase);
      if (slot >= 0 && phase == 0) begin
        record = cs.slots[slot];
        for (int lane = 0; lane < NUM_LANES; lane++)
        coverage.sample_lane(lane, record.fault[lane], record.skew[lane]);
      end
      @(negedge vif.clk_i);
    end
  endtask
endclass
