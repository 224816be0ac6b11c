// Alignment buffer for the partner partial scores. We assemble the beats into
// words and keep a finished word in one of four entries, indexed by the low
// crossing ID bits, when its crossing is among the next four deadlines. At each
// deadline the crossing takes its entry, or the word finishing in that cycle.
module ashl_score_align
  import ashl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    dp_rst_ni,
    input  logic                    seq_locked_i,
    input  logic                    marker_i,
    input  logic       [ XID_W-1:0] marker_xid_i,
    input  logic       [       3:0] wait_i,
    input  logic                    crossing_i,
    input  logic                    casc_in_valid_i,
    input  logic       [CASC_W-1:0] casc_in_data_i,
    output logic                    take_valid_o,
    output logic       [ XID_W-1:0] take_xid_o,
    output logic                    take_present_o,
    output casc_word_t              take_word_o
);

  localparam int unsigned DueLen = CASC_WAIT_MAX + 2;
  localparam int unsigned SlotW = $clog2(CASC_KEEP);

  typedef enum logic [1:0] {
    AssemblyIdle,
    AssemblyHead,
    AssemblyFirst
  } assembly_state_e;

  // Deadline strobe
  // A deadline comes 2 + W cycles after each of our crossings.
  logic [DueLen-1:0] due_q;
  logic              deadline;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[DueLen-2:0], crossing_i};
    end
  end

  assign deadline = due_q[5'(wait_i)+5'd1];

  // Next deadline crossing
  logic             lock_now;
  logic [XID_W-1:0] next_xid_q;

  assign lock_now = !seq_locked_i && marker_i;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      next_xid_q <= '0;
    end else if (lock_now) begin
      next_xid_q <= marker_xid_i;
    end else if (deadline) begin
      next_xid_q <= next_xid_q + 1'b1;
    end
  end

  // Word assembly
  logic                                     beat_take;
  logic            [       1:0]             beat;
  logic                                     beat_head;
  logic                                     beat_first;
  logic                                     complete;
  assembly_state_e                          assembly_q;
  logic            [ XID_W-1:0]             head_xid_q;
  logic            [FLAG_W-1:0]             head_flags_q;
  logic            [ GEN_W-1:0]             head_gen_q;
  logic            [       1:0][XSUM_W-1:0] first_sum_q;
  casc_word_t                               word;

  // Take beats from the marker cycle on, because the sequencer locks in that cycle.
  assign beat_take = casc_in_valid_i && (seq_locked_i || marker_i);
  assign beat = casc_in_data_i[CASC_BEAT_LSB+:2];
  assign beat_head = beat_take && beat == 2'd0;
  assign beat_first = beat_take && beat == 2'd1 && assembly_q == AssemblyHead;
  assign complete = beat_take && beat == 2'd2 && assembly_q == AssemblyFirst;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      assembly_q <= AssemblyIdle;
    end else if (beat_head) begin
      assembly_q <= AssemblyHead;
    end else if (beat_first) begin
      assembly_q <= AssemblyFirst;
    end else begin
      assembly_q <= AssemblyIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_head) begin
      head_xid_q   <= casc_in_data_i[XID_W-1:0];
      head_flags_q <= casc_in_data_i[CASC_FLAGS_LSB+:FLAG_W];
      head_gen_q   <= casc_in_data_i[CASC_GEN_LSB+:GEN_W];
    end
    if (beat_first) begin
      first_sum_q[0] <= casc_in_data_i[XSUM_W-1:0];
      first_sum_q[1] <= casc_in_data_i[2*XSUM_W-1:XSUM_W];
    end
  end

  assign word.xid = head_xid_q;
  assign word.flags = head_flags_q;
  assign word.gen = head_gen_q;
  assign word.exact_sum[0] = first_sum_q[0];
  assign word.exact_sum[1] = first_sum_q[1];
  assign word.exact_sum[2] = casc_in_data_i[XSUM_W-1:0];
  assign word.exact_sum[3] = casc_in_data_i[2*XSUM_W-1:XSUM_W];

  // Keep decision
  logic [XID_W-1:0] ahead;
  logic             keep;
  logic             bypass;
  logic [SlotW-1:0] slot_new;
  logic [SlotW-1:0] slot_due;

  assign ahead = head_xid_q - next_xid_q;
  assign keep = complete && ahead < XID_W'(CASC_KEEP);
  assign bypass = deadline && keep && ahead == '0;
  assign slot_new = head_xid_q[SlotW-1:0];
  assign slot_due = next_xid_q[SlotW-1:0];

  // Entry registers
  // A word that finishes at its deadline goes straight out, so that no entry is
  // written and emptied in the same cycle.
  logic       [CASC_KEEP-1:0] held_q;
  casc_word_t                 entry_q[CASC_KEEP];

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      held_q <= '0;
    end else begin
      if (deadline) begin
        held_q[slot_due] <= 1'b0;
      end
      if (keep && !bypass) begin
        held_q[slot_new] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep && !bypass) begin
      entry_q[slot_new] <= word;
    end
  end

  // Word taken at the deadline
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      take_valid_o <= 1'b0;
    end else begin
      take_valid_o <= deadline;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deadline) begin
      take_xid_o     <= next_xid_q;
      take_present_o <= bypass || held_q[slot_due];
      take_word_o    <= bypass ? word : entry_q[slot_due];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Upper bits of the beats
  logic unused_bits;
  assign unused_bits = ^{casc_in_data_i[CASC_BEAT_LSB-1:2*XSUM_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
