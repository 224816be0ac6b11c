// Crossing sequencer of the receiver. It locks to the first marker after reset,
// then runs the slots on its own and only checks later markers. The receive
// window and the read-out are both timed from that lock, so the lanes, the
// beats and T0 all count from one slot. The counters run a cycle behind the
// marker to line up with the input registers of the lanes.
module ashl_rx_seq
  import ashl_pkg::*;
#(
    parameter int unsigned PTR_W = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   marker_i,
    input  logic [      XID_W-1:0] marker_xid_i,
    input  logic [RX_OFFSET_W-1:0] rx_offset_i,
    input  logic [  NUM_LANES-1:0] lane_enable_i,
    input  logic                   bank_tag_i,
    output logic                   locked_o,
    output logic                   locked_event_o,
    output logic                   slot_start_o,
    output logic [      XID_W-1:0] slot_xid_o,
    output logic                   marker_error_o,
    output logic                   window_run_o,
    output logic [    PHASE_W-1:0] window_phase_o,
    output logic [      XID_W-1:0] window_xid_o,
    output logic [      PTR_W-1:0] window_base_o,
    output logic                   rd_active_o,
    output logic [ WORD_IDX_W-1:0] rd_word_o,
    output logic [      PTR_W-1:0] rd_base_o,
    output logic [      XID_W-1:0] rd_xid_o,
    output logic                   rd_bank_o,
    output logic [  NUM_LANES-1:0] rd_enable_o,
    output logic                   rd_marker_o,
    output logic                   t0_o,
    output logic [      XID_W-1:0] t0_xid_o
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PHASE_W-1:0] WINDOW_END = PHASE_W'(SLIP_MAX);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);
  localparam logic [WORD_IDX_W-1:0] T0_WORD = WORD_IDX_W'(FRAME_WORDS - 4);
  localparam logic [PTR_W-1:0] BASE_STEP = PTR_W'(FRAME_WORDS);

  // Eight entries indexed by the crossing ID are enough, because a context is read
  // at most R + 12 cycles after its slot starts, which is under seven slots.
  localparam int unsigned CTX_W = 3;
  localparam int unsigned CTX_DEPTH = 2 ** CTX_W;

  // Slot counter
  logic locked_q;
  logic locked_event_q;
  logic slot_start_q;
  logic [PHASE_W-1:0] phase_q;
  logic [XID_W-1:0] slot_xid_q;
  logic lock_now;
  logic slot_wrap;

  assign lock_now  = !locked_q && marker_i;
  assign slot_wrap = phase_q == LAST_PHASE;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      locked_event_q <= 1'b0;
      slot_start_q <= 1'b0;
      phase_q <= '0;
      slot_xid_q <= '0;
    end else if (lock_now) begin
      locked_q <= 1'b1;
      locked_event_q <= 1'b1;
      slot_start_q <= 1'b1;
      phase_q <= '0;
      slot_xid_q <= marker_xid_i;
    end else if (locked_q) begin
      locked_event_q <= 1'b0;
      slot_start_q <= slot_wrap;
      phase_q <= slot_wrap ? '0 : phase_q + 1'b1;
      if (slot_wrap) begin
        slot_xid_q <= slot_xid_q + 1'b1;
      end
    end
  end

  // Marker check
  logic marker_q;
  logic [XID_W-1:0] marker_xid_q;
  logic marker_bad;
  logic slot_bad_q;
  logic slot_bad;
  logic marker_error_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      marker_q <= 1'b0;
    end else begin
      marker_q <= marker_i;
    end
  end

  always_ff @(posedge clk_i) begin
    marker_xid_q <= marker_xid_i;
  end

  // We skip the locking marker itself but check the rest of its slot.
  always_comb begin
    if (!locked_q || locked_event_q) begin
      marker_bad = 1'b0;
    end else if (phase_q == '0) begin
      marker_bad = !marker_q || marker_xid_q != slot_xid_q;
    end else begin
      marker_bad = marker_q;
    end
  end

  assign slot_bad = marker_bad || (slot_bad_q && phase_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_bad_q <= 1'b0;
      marker_error_q <= 1'b0;
    end else begin
      slot_bad_q <= slot_bad;
      marker_error_q <= locked_q && slot_wrap && slot_bad;
    end
  end

  // Slot context ring
  // We take the bank tag in the slot_start cycle because that is when the
  // model store presents the new bank of a swap.
  logic [CTX_DEPTH-1:0] ctx_bank_q;
  logic [CTX_DEPTH-1:0] ctx_marker_q;
  logic [NUM_LANES-1:0] ctx_enable_q[CTX_DEPTH];
  logic [CTX_W-1:0] slot_entry;

  assign slot_entry = slot_xid_q[CTX_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_bank_q   <= '0;
      ctx_marker_q <= '0;
      for (int unsigned e = 0; e < CTX_DEPTH; e++) begin
        ctx_enable_q[e] <= '0;
      end
    end else begin
      if (slot_start_q) begin
        ctx_bank_q[slot_entry]   <= bank_tag_i;
        ctx_enable_q[slot_entry] <= lane_enable_i;
      end
      if (locked_q && slot_wrap) begin
        ctx_marker_q[slot_entry] <= slot_bad;
      end
    end
  end

  // Receive-window counter
  logic [RX_OFFSET_W-1:0] window_wait;
  logic [RX_OFFSET_W-1:0] window_count_q;
  logic window_pending_q;
  logic window_run_q;
  logic [PHASE_W-1:0] window_phase_q;
  logic [XID_W-1:0] window_xid_q;
  logic [PTR_W-1:0] window_base_q;
  logic window_wrap;

  assign window_wait = (rx_offset_i > RX_OFFSET_W'(RX_OFFSET_MIN))
                  ? rx_offset_i - RX_OFFSET_W'(RX_OFFSET_MIN) : '0;
  assign window_wrap = window_phase_q == LAST_PHASE;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      window_count_q <= '0;
      window_pending_q <= 1'b0;
      window_run_q <= 1'b0;
      window_phase_q <= '0;
      window_xid_q <= '0;
      window_base_q <= '0;
    end else if (lock_now) begin
      window_count_q <= window_wait;
      window_pending_q <= window_wait != '0;
      window_run_q <= window_wait == '0;
      window_phase_q <= '0;
      window_xid_q <= marker_xid_i;
      window_base_q <= '0;
    end else if (window_pending_q) begin
      window_count_q <= window_count_q - 1'b1;
      if (window_count_q == RX_OFFSET_W'(1)) begin
        window_pending_q <= 1'b0;
        window_run_q <= 1'b1;
      end
    end else if (window_run_q) begin
      window_phase_q <= window_wrap ? '0 : window_phase_q + 1'b1;
      if (window_wrap) begin
        window_xid_q  <= window_xid_q + 1'b1;
        window_base_q <= window_base_q + BASE_STEP;
      end
    end
  end

  // Read-out counter
  logic rd_start;
  logic rd_active_q;
  logic [WORD_IDX_W-1:0] rd_word_q;
  logic [PTR_W-1:0] rd_base_q;
  logic [XID_W-1:0] rd_xid_q;
  logic rd_bank_q;
  logic [NUM_LANES-1:0] rd_enable_q;

  assign rd_start = window_run_q && window_phase_q == WINDOW_END;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_word_q   <= '0;
    end else if (rd_start) begin
      rd_active_q <= 1'b1;
      rd_word_q   <= '0;
    end else if (rd_active_q) begin
      rd_active_q <= rd_word_q != LAST_WORD;
      rd_word_q   <= rd_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_start) begin
      rd_base_q <= window_base_q;
      rd_xid_q <= window_xid_q;
      rd_bank_q <= ctx_bank_q[window_xid_q[CTX_W-1:0]];
      rd_enable_q <= ctx_enable_q[window_xid_q[CTX_W-1:0]];
    end
  end

  // T0 strobe
  logic t0_q;
  logic [XID_W-1:0] t0_xid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t0_q <= 1'b0;
    end else begin
      t0_q <= rd_active_q && rd_word_q == T0_WORD;
    end
  end

  always_ff @(posedge clk_i) begin
    t0_xid_q <= rd_xid_q;
  end

  // Output assignments
  assign locked_o = locked_q;
  assign locked_event_o = locked_event_q;
  assign slot_start_o = slot_start_q;
  assign slot_xid_o = slot_xid_q;
  assign marker_error_o = marker_error_q;
  assign window_run_o = window_run_q;
  assign window_phase_o = window_phase_q;
  assign window_xid_o = window_xid_q;
  assign window_base_o = window_base_q;
  assign rd_active_o = rd_active_q;
  assign rd_word_o = rd_word_q;
  assign rd_base_o = rd_base_q;
  assign rd_xid_o = rd_xid_q;
  assign rd_bank_o = rd_bank_q;
  assign rd_enable_o = rd_enable_q;
  assign rd_marker_o = ctx_marker_q[rd_xid_q[CTX_W-1:0]];
  assign t0_o = t0_q;
  assign t0_xid_o = t0_xid_q;

endmodule
