// Functional coverage of both top-level testbenches, with plain counters for the summary

typedef enum int {
  EVENT_SWAP,
  EVENT_HARD_RESET,
  EVENT_SOFT_RESET,
  EVENT_RELOCK
} event_kind_e;

// Refused accesses, told apart by address, data and the host's own view of CTRL
typedef enum int {
  REFUSE_PATH_RUNNING,
  REFUSE_PATH_VALUE,
  REFUSE_MENU_PENDING,
  REFUSE_SWAP_ARM,
  REFUSE_SWAP_NOW,
  REFUSE_SWAP_BOTH,
  REFUSE_MODEL_WRITE,
  REFUSE_SPY_CTRL,
  REFUSE_SPY_SETUP,
  REFUSE_SPY_ADDR,
  REFUSE_PB_START,
  REFUSE_PB_STOP,
  REFUSE_PB_BOTH,
  REFUSE_PB_SETUP,
  REFUSE_ABSENT,
  REFUSE_UNLISTED_WRITE,
  REFUSE_MODEL_READ,
  REFUSE_SPY_READ,
  REFUSE_UNLISTED_READ
} refuse_kind_e;

typedef enum int {
  CHANGE_RAISED,
  CHANGE_CLEARED
} irq_change_e;

typedef enum int {
  OUTCOME_FIRED,
  OUTCOME_VETOED,
  OUTCOME_PRESCALED
} trigger_outcome_e;

typedef enum int {
  RESET_HARD,
  RESET_SOFT,
  RESET_RELOCK
} reset_kind_e;

typedef enum int {
  RESET_MID_TRAFFIC,
  RESET_FIRST_CYCLE
} reset_moment_e;

localparam int NUM_FLAGS = 7;
localparam int NUM_IRQ_SOURCES = 14;
localparam int NUM_WINDOW_KINDS = 6;
localparam int NUM_SPY_CAUSES = 4;
localparam int PARTNER_IGNORED = 7;

// One reset as the host performed it, judged against the port history at the end
class tb_reset_note;
  reset_kind_e kind;
  longint first;
  longint after;
endclass

class tb_cover;
  bit cascade;

  int lane;
  int fault_kind;
  int skew_value;
  int marker_kind;
  int event_kind;
  int flag;
  int cause;
  int mode;
  int order;
  int classes;
  int leaf_level;
  int depth;
  int window_kind;
  int arm_phase;
  int swap_frame;
  int trigger_bit;
  int trigger_outcome;
  int irq_source;
  int irq_change;
  int refuse_kind;
  int response_channel;
  int rate_interval;
  int spy_cause;
  int playback_count;
  int partner;
  int reset_kind;
  int reset_moment;

  int fault_count[NUM_FAULTS];
  int marker_count[NUM_MARKER_KINDS];
  int skew_zero_count;
  int skew_max_count;
  int event_count[4];

  // Port history for the reset points
  bit link_busy_at[longint];
  bit input_at[longint];
  tb_reset_note resets[$];

  // Stimulus
  covergroup lane_cg;
    lane_number: coverpoint lane {bins lane[] = {[0 : NUM_LANES - 1]};}
    fault: coverpoint fault_kind {bins kind[] = {[0 : NUM_FAULTS - 1]};}
    skew: coverpoint skew_value {bins skew[] = {[0 : SLIP_MAX]};}
    fault_by_lane: cross lane_number, fault;
  endgroup

  covergroup marker_cg;
    coverpoint marker_kind {bins kind[] = {[0 : NUM_MARKER_KINDS - 1]};}
  endgroup

  covergroup event_cg;
    coverpoint event_kind {
      bins swap = {EVENT_SWAP};
      bins hard_reset = {EVENT_HARD_RESET};
      bins soft_reset = {EVENT_SOFT_RESET};
      bins relock = {EVENT_RELOCK};
    }
  endgroup

  // Decision and result words
  covergroup flag_cg;
    coverpoint flag {
      bins link = {0};
      bins lock = {1};
      bins marker = {2};
      bins model = {3};
      bins cascade = {4};
      bins missing = {5};
      bins xform = {6};
    }
  endgroup

  covergroup cause_cg;
    coverpoint cause {
      bins link = {0};
      bins lock = {1};
      bins marker = {2};
      bins model = {3};
      bins cascade = {4};
      bins missing = {5};
      bins xform = {6};
    }
  endgroup

  // Model shape of the bank that scored a released crossing
  covergroup xform_cg;
    xform_mode: coverpoint mode {bins logistic = {0}; bins softmax = {1};}
    xform_order: coverpoint order {bins order[] = {[3 : 6]};}
    class_count: coverpoint classes {bins classes[] = {[1 : 4]};}
    mode_order_classes: cross xform_mode, xform_order, class_count;
  endgroup

  covergroup early_leaf_cg;
    coverpoint leaf_level {bins level[] = {[0 : 5]};}
  endgroup

  covergroup depth_cg;
    coverpoint depth {bins shallow[] = {[0 : 5]}; bins full = {6};}
  endgroup

  covergroup window_cg;
    coverpoint window_kind {
      bins a_only = {0};
      bins a_and_b = {1};
      bins b_both_beats = {2};
      bins zero_length = {3};
      bins overflow = {4};
      bins b_only = {5};
    }
  endgroup

  // Bank swap
  covergroup arm_cg;
    coverpoint arm_phase {bins phase[] = {[0 : SLOT_CYCLES - 1]};}
  endgroup

  covergroup swap_cg;
    coverpoint swap_frame {bins clean = {0}; bins crc_error = {1};}
  endgroup

  // Trigger bits of unflagged decisions
  covergroup trigger_cg;
    bit_number: coverpoint trigger_bit {bins bit_number[] = {[0 : 7]};}
    outcome: coverpoint trigger_outcome {
      bins fired = {OUTCOME_FIRED};
      bins vetoed = {OUTCOME_VETOED};
      bins prescaled = {OUTCOME_PRESCALED};
    }
    outcome_by_bit: cross bit_number, outcome;
  endgroup

  covergroup irq_cg;
    source: coverpoint irq_source {bins source[] = {[0 : NUM_IRQ_SOURCES - 1]};}
    change: coverpoint irq_change {bins raised = {CHANGE_RAISED}; bins cleared = {CHANGE_CLEARED};}
    change_by_source: cross source, change;
  endgroup

  covergroup refuse_cg;
    coverpoint refuse_kind {
      bins path_running = {REFUSE_PATH_RUNNING};
      bins path_value = {REFUSE_PATH_VALUE};
      bins menu_pending = {REFUSE_MENU_PENDING};
      bins swap_arm = {REFUSE_SWAP_ARM};
      bins swap_now = {REFUSE_SWAP_NOW};
      bins swap_both = {REFUSE_SWAP_BOTH};
      bins model_write = {REFUSE_MODEL_WRITE};
      bins spy_ctrl = {REFUSE_SPY_CTRL};
      bins spy_setup = {REFUSE_SPY_SETUP};
      bins spy_addr = {REFUSE_SPY_ADDR};
      bins pb_start = {REFUSE_PB_START};
      bins pb_stop = {REFUSE_PB_STOP};
      bins pb_both = {REFUSE_PB_BOTH};
      bins pb_setup = {REFUSE_PB_SETUP};
      bins absent = {REFUSE_ABSENT};
      bins unlisted_write = {REFUSE_UNLISTED_WRITE};
      bins model_read = {REFUSE_MODEL_READ};
      bins spy_read = {REFUSE_SPY_READ};
      bins unlisted_read = {REFUSE_UNLISTED_READ};
    }
    channel: coverpoint response_channel {bins write_slverr = {0}; bins read_slverr = {1};}
  endgroup

  // Monitor
  covergroup rate_cg;
    coverpoint rate_interval {bins single = {1}; bins longer = {[2 : 24'hFF_FFFF]};}
  endgroup

  covergroup spy_cg;
    coverpoint spy_cause {
      bins trigger_bit = {0}; bins error = {1}; bins match = {2}; bins forced = {3};
    }
  endgroup

  covergroup playback_cg;
    coverpoint playback_count {bins continuous = {0}; bins counted = {[1 : 16'hFFFF]};}
  endgroup

  // Cascade partner word at the deadline
  covergroup partner_cg;
    coverpoint partner {
      bins on_time = {1};
      bins late = {2};
      bins missing = {3};
      bins other_id = {4};
      bins other_generation = {5};
      bins flagged = {6};
      bins ignored = {PARTNER_IGNORED};
    }
  endgroup

  covergroup reset_cg;
    kind: coverpoint reset_kind {
      bins hard_reset = {RESET_HARD}; bins soft_reset = {RESET_SOFT}; bins relock = {RESET_RELOCK};
    }
    moment: coverpoint reset_moment {
      bins mid_traffic = {RESET_MID_TRAFFIC}; bins first_cycle_after = {RESET_FIRST_CYCLE};
    }
    moment_by_kind: cross kind, moment;
  endgroup

  function new();
    lane_cg = new();
    marker_cg = new();
    event_cg = new();
    flag_cg = new();
    cause_cg = new();
    xform_cg = new();
    early_leaf_cg = new();
    depth_cg = new();
    window_cg = new();
    arm_cg = new();
    swap_cg = new();
    trigger_cg = new();
    irq_cg = new();
    refuse_cg = new();
    rate_cg = new();
    spy_cg = new();
    playback_cg = new();
    partner_cg = new();
    reset_cg = new();
  endfunction

  function void sample_lane(int lane_index, int fault, int skew);
    lane = lane_index;
    fault_kind = fault;
    skew_value = skew;
    fault_count[fault]++;
    if (skew == 0) skew_zero_count++;
    if (skew == SLIP_MAX) skew_max_count++;
    lane_cg.sample();
  endfunction

  function void sample_marker(int kind);
    marker_kind = kind;
    marker_count[kind]++;
    marker_cg.sample();
  endfunction

  function void sample_event(event_kind_e kind);
    event_kind = kind;
    event_count[kind]++;
    event_cg.sample();
  endfunction

  // A decision or result word that arrived in its own cycle, with the model's record of it
  function void sample_decision(tb_case cs, int slot, logic [DEC_WORD_W-1:0] word,
                                bit bank_changed);
    tb_cover_record record = cs.cover_at.exists(slot) ? cs.cover_at[slot] : null;
    logic [7:0] flags = word[19:12];

    for (int i = 0; i < NUM_FLAGS; i++)
    if (flags[i]) begin
      flag = i;
      flag_cg.sample();
    end
    if ($countones(flags) == 1) begin
      for (int i = 0; i < NUM_FLAGS; i++) if (flags[i]) cause = i;
      cause_cg.sample();
    end

    // The first decision with the other bank tag belongs to the swap slot
    if (bank_changed) begin
      swap_frame = 0;
      if (slot < cs.slots.size())
        foreach (cs.slots[slot].fault[n]) if (cs.slots[slot].fault[n] == FAULT_CRC) swap_frame = 1;
      swap_cg.sample();
    end

    if (record == null) return;
    mode = record.mode;
    order = record.order;
    classes = record.classes;
    xform_cg.sample();
    for (int i = 0; i < 6; i++)
    if (record.leaf_levels[i]) begin
      leaf_level = i;
      early_leaf_cg.sample();
    end
    for (int i = 0; i <= 6; i++)
    if (record.depths[i]) begin
      depth = i;
      depth_cg.sample();
    end
    for (int i = 0; i < NUM_WINDOW_KINDS; i++)
    if (record.windows[i]) begin
      window_kind = i;
      window_cg.sample();
    end

    if (flags == 0 && !cascade)
      for (int i = 0; i < 8; i++) begin
        trigger_bit = i;
        if (word[i]) begin
          trigger_outcome = OUTCOME_FIRED;
          trigger_cg.sample();
        end
        if (record.candidates[i] && !record.passed[i]) begin
          trigger_outcome = OUTCOME_VETOED;
          trigger_cg.sample();
        end
        if (record.passed[i] && !word[i]) begin
          trigger_outcome = OUTCOME_PRESCALED;
          trigger_cg.sample();
        end
      end

    if (record.rate_end > 0) begin
      rate_interval = record.rate_end;
      rate_cg.sample();
    end
    for (int i = 0; i < NUM_SPY_CAUSES; i++)
    if (record.spy_causes[i]) begin
      spy_cause = i;
      spy_cg.sample();
    end
    if (record.partner > 0) begin
      partner = record.partner;
      partner_cg.sample();
    end
  endfunction

  function void sample_irq(logic [AXI_DATA_W-1:0] old_status, logic [AXI_DATA_W-1:0] new_status);
    for (int i = 0; i < NUM_IRQ_SOURCES; i++)
    if (old_status[i] != new_status[i]) begin
      irq_source = i;
      irq_change = new_status[i] ? CHANGE_RAISED : CHANGE_CLEARED;
      irq_cg.sample();
    end
  endfunction

  // Without a cycle check of irq_o, the cascade testbench takes the model's trace
  function void sample_irq_trace(tb_case cs);
    logic [AXI_DATA_W-1:0] status = '0;
    foreach (cs.irq_changes[i]) begin
      sample_irq(status, cs.irq_changes[i].status);
      status = cs.irq_changes[i].status;
    end
  endfunction

  function void sample_arm(tb_case cs, longint accepted);
    longint phase;
    if (cs.m0 < 0 || cs.slot_at(accepted - cs.m0, phase) < 0) return;
    arm_phase = int'(phase);
    arm_cg.sample();
  endfunction

  function void sample_refusal(bit is_write, logic [AXI_ADDR_W-1:0] addr,
                               logic [AXI_DATA_W-1:0] data, bit soft_reset);
    string name = reg_name(addr);
    logic [AXI_ADDR_W-1:0] rate_first = reg_addr("RATE_PRE0");
    logic [AXI_ADDR_W-1:0] rate_last = reg_addr("RATE_STATUS");
    bit menu = name.len() > 5 && name.substr(0, 4) == "TRIG_";
    bit absent = cascade && (menu || name == "MENU_COMMIT" || name == "MENU_STATUS" ||
                             name == "DEFAULT_DECISION" || (addr >= rate_first && addr <= rate_last));
    response_channel = is_write ? 0 : 1;
    if (absent) refuse_kind = REFUSE_ABSENT;
    else if (!is_write)
      case (name)
        "MODEL_DATA": refuse_kind = REFUSE_MODEL_READ;
        "SPY_DATA": refuse_kind = REFUSE_SPY_READ;
        default: refuse_kind = REFUSE_UNLISTED_READ;
      endcase
    else if (menu) refuse_kind = REFUSE_MENU_PENDING;
    else
      case (name)
        "RX_OFFSET", "LATENCY", "CASCADE_CFG":
        refuse_kind = soft_reset ? REFUSE_PATH_VALUE : REFUSE_PATH_RUNNING;
        "SWAP_CTRL":
        refuse_kind = (data[31] && data[30]) ? REFUSE_SWAP_BOTH :
            data[31] ? REFUSE_SWAP_NOW : REFUSE_SWAP_ARM;
        "MODEL_DATA": refuse_kind = REFUSE_MODEL_WRITE;
        "SPY_CTRL": refuse_kind = REFUSE_SPY_CTRL;
        "SPY_TRIG", "SPY_POST": refuse_kind = REFUSE_SPY_SETUP;
        "SPY_ADDR": refuse_kind = REFUSE_SPY_ADDR;
        "PB_CTRL":
        refuse_kind = (data[31] && data[30]) ? REFUSE_PB_BOTH :
            data[31] ? REFUSE_PB_STOP : REFUSE_PB_START;
        "PB_CFG", "PB_ADDR", "PB_DATA_LO", "PB_DATA_HI": refuse_kind = REFUSE_PB_SETUP;
        default: refuse_kind = REFUSE_UNLISTED_WRITE;
      endcase
    refuse_cg.sample();
  endfunction

  function void sample_playback(int count);
    playback_count = count;
    playback_cg.sample();
  endfunction

  // First cycle of the reset, and first cycle after it
  function void note_reset(reset_kind_e kind, longint first, longint after);
    tb_reset_note entry = new();
    entry.kind  = kind;
    entry.first = first;
    entry.after = after;
    resets.push_back(entry);
  endfunction

  // Link, marker and host activity per cycle, read where the sink reads the outputs
  task watch(virtual tb_bdt_if vif);
    forever begin
      @(negedge vif.clk_i);
      #(SETTLE_PS);
      if (|vif.link_valid_i) link_busy_at[now_cycle] = 1;
      if (vif.marker_i || |vif.link_sof_i || vif.s_axi_awvalid || vif.s_axi_arvalid)
        input_at[now_cycle] = 1;
    end
  endtask

  local function void sample_resets();
    foreach (resets[i]) begin
      bit busy = 0;
      for (longint cycle = resets[i].first - SLOT_CYCLES; cycle <= resets[i].first; cycle++)
      if (link_busy_at.exists(cycle)) busy = 1;
      reset_kind = resets[i].kind;
      if (busy) begin
        reset_moment = RESET_MID_TRAFFIC;
        reset_cg.sample();
      end
      if (resets[i].after >= 0 && input_at.exists(resets[i].after)) begin
        reset_moment = RESET_FIRST_CYCLE;
        reset_cg.sample();
      end
    end
    resets.delete();
  endfunction

  function void summary();
    string missed = "";
    string fault_names[NUM_FAULTS] = '{
        "none",
        "crc",
        "missing",
        "late",
        "early",
        "xid",
        "length",
        "garbage"
    };
    string marker_names[NUM_MARKER_KINDS] = '{"normal", "missing", "mistimed", "wrong_id"};
    string line = "cover: faults";
    sample_resets();
    foreach (fault_count[i]) begin
      line = $sformatf("%s %s %0d", line, fault_names[i], fault_count[i]);
      if (fault_count[i] == 0) missed = {missed, " fault_", fault_names[i]};
    end
    $display("%s", line);
    line = "cover: markers";
    foreach (marker_count[i]) begin
      line = $sformatf("%s %s %0d", line, marker_names[i], marker_count[i]);
      if (marker_count[i] == 0) missed = {missed, " marker_", marker_names[i]};
    end
    $display("%s", line);
    $display("cover: skew0 %0d skew%0d %0d swaps %0d hard_resets %0d soft_resets %0d relocks %0d",
             skew_zero_count, SLIP_MAX, skew_max_count, event_count[EVENT_SWAP],
             event_count[EVENT_HARD_RESET], event_count[EVENT_SOFT_RESET],
             event_count[EVENT_RELOCK]);
    if (skew_zero_count == 0) missed = {missed, " skew0"};
    if (skew_max_count == 0) missed = {missed, " skew8"};
    foreach (event_count[i]) begin
      event_kind_e kind = event_kind_e'(i);
      if (event_count[i] == 0) missed = {missed, " ", kind.name()};
    end
    if (missed != "") $display("cover: not hit:%s", missed);
  endfunction
endclass
