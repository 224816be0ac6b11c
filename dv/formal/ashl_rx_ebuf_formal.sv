// Sequencer, one lane and its elastic buffer under free link input, for the ebuf proof
module ashl_rx_ebuf_formal
  import ashl_pkg::*;
#(
    parameter int unsigned PTR_W = 4
) (
    input logic                   clk_i,
    input logic                   dp_rst_ni,
    input logic                   marker_i,
    input logic [      XID_W-1:0] marker_xid_i,
    input logic [RX_OFFSET_W-1:0] rx_offset_i,
    input logic [     LANE_W-1:0] link_data_i,
    input logic                   link_valid_i,
    input logic                   link_sof_i
);

  localparam int unsigned Depth = 2 ** PTR_W;

  logic                  window_run;
  logic [   PHASE_W-1:0] window_phase;
  logic [     XID_W-1:0] window_xid;
  logic [     PTR_W-1:0] window_base;
  logic                  rd_active;
  logic [WORD_IDX_W-1:0] rd_word;
  logic [     PTR_W-1:0] rd_base;
  logic [     XID_W-1:0] rd_xid;
  logic                  wr_en;
  logic [     PTR_W-1:0] wr_base;
  logic [WORD_IDX_W-1:0] wr_word;
  logic [ PAYLOAD_W-1:0] wr_payload;
  logic [ PAYLOAD_W-1:0] rd_payload;

  /* verilator lint_off PINCONNECTEMPTY */
  ashl_rx_seq #(
      .PTR_W(PTR_W)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_ni),
      .marker_i      (marker_i),
      .marker_xid_i  (marker_xid_i),
      .rx_offset_i   (rx_offset_i),
      .lane_enable_i ('1),
      .bank_tag_i    (1'b0),
      .locked_o      (),
      .locked_event_o(),
      .slot_start_o  (),
      .slot_xid_o    (),
      .marker_error_o(),
      .window_run_o  (window_run),
      .window_phase_o(window_phase),
      .window_xid_o  (window_xid),
      .window_base_o (window_base),
      .rd_active_o   (rd_active),
      .rd_word_o     (rd_word),
      .rd_base_o     (rd_base),
      .rd_xid_o      (rd_xid),
      .rd_bank_o     (),
      .rd_enable_o   (),
      .rd_marker_o   (),
      .t0_o          (),
      .t0_xid_o      ()
  );

  ashl_rx_lane #(
      .PTR_W(PTR_W)
  ) u_lane (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_ni),
      .link_data_i   (link_data_i),
      .link_valid_i  (link_valid_i),
      .link_sof_i    (link_sof_i),
      .window_run_i  (window_run),
      .window_phase_i(window_phase),
      .window_xid_i  (window_xid),
      .window_base_i (window_base),
      .judge_i       (rd_active && rd_word == WORD_IDX_W'(FRAME_WORDS - 1)),
      .judge_half_i  (rd_xid[0]),
      .enable_i      (1'b1),
      .lock_good_i   (8'd1),
      .lock_bad_i    (8'd1),
      .wr_en_o       (wr_en),
      .wr_base_o     (wr_base),
      .wr_word_o     (wr_word),
      .wr_payload_o  (wr_payload),
      .error_o       (),
      .unlocked_o    (),
      .lock_lost_o   (),
      .locked_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ashl_rx_ebuf #(
      .PTR_W(PTR_W)
  ) u_ebuf (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_ni),
      .wr_en_i     (wr_en),
      .wr_base_i   (wr_base),
      .wr_word_i   (wr_word),
      .wr_payload_i(wr_payload),
      .rd_en_i     (rd_active),
      .rd_base_i   (rd_base),
      .rd_word_i   (rd_word),
      .rd_payload_o(rd_payload)
  );

  // Reset at the start, and a receive offset that changes only in soft reset
  logic                   started_q = 1'b0;
  logic [RX_OFFSET_W-1:0] rx_offset_q;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    rx_offset_q <= rx_offset_i;
  end

  always_comb begin
    if (!started_q) assume (!dp_rst_ni);
    assume (rx_offset_i >= RX_OFFSET_W'(RX_OFFSET_MIN));
    if (started_q && dp_rst_ni) assume (rx_offset_i == rx_offset_q);
  end

  // Shadow of every entry with the crossing base that wrote it
  logic [Depth-1:0]            held_q;
  logic [Depth-1:0][PTR_W-1:0] owner_q;
  logic [PTR_W-1:0]            wr_ptr;
  logic [PTR_W-1:0]            rd_ptr;

  assign wr_ptr = wr_base + PTR_W'(wr_word);
  assign rd_ptr = rd_base + PTR_W'(rd_word);

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      held_q <= '0;
    end else begin
      if (rd_active) held_q[rd_ptr] <= 1'b0;
      if (wr_en) begin
        held_q[wr_ptr]  <= 1'b1;
        owner_q[wr_ptr] <= wr_base;
      end
    end
  end

  always_comb begin
    if (started_q && dp_rst_ni) begin
      // Overflow, when a word overwrites one of another crossing not yet read
      assert (!(wr_en && held_q[wr_ptr] && owner_q[wr_ptr] != wr_base));

      // Underflow, when a word arrives after its read
      assert (!(wr_en && rd_active && wr_base == rd_base && wr_word <= rd_word));

      // A read finds a word of another crossing
      assert (!(rd_active && held_q[rd_ptr] && owner_q[rd_ptr] != rd_base));
    end
  end

  // Invariants for the induction, with the window phase as the time base. A
  // read of word w is at phase 9 + w of its window, and a frame that starts at
  // phase p (at most 8) writes word w at phase p + w. Both may run into the
  // next window, whose base is 11 entries on.
  localparam logic [PTR_W-1:0] BaseStep = PTR_W'(FRAME_WORDS);
  localparam logic [PHASE_W-1:0] ReadPhase = PHASE_W'(SLIP_MAX + 1);

  logic [PHASE_W-1:0] phase;
  logic               late_half;
  logic [  PTR_W-1:0] prev_base;
  logic [  PTR_W-1:0] offset         [Depth];
  logic [  PHASE_W:0] frame_start_at;

  assign phase = u_seq.window_phase_q;
  assign late_half = phase >= ReadPhase;
  assign prev_base = window_base - BaseStep;
  assign frame_start_at = (u_lane.own_base_q == window_base)
      ? {1'b0, phase} - 5'(u_lane.word_q)
      : {1'b0, phase} + 5'(SLOT_CYCLES) - 5'(u_lane.word_q);

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      offset[e] = PTR_W'(e) - owner_q[e];
    end
  end

  always_comb begin
    if (started_q && dp_rst_ni) begin
      // Sequencer
      assert (phase <= PHASE_W'(SLOT_CYCLES - 1));
      if (!u_seq.locked_q) assert (!u_seq.window_pending_q && !window_run);
      if (u_seq.window_pending_q) assert (!window_run);
      if (!window_run) assert (phase == '0 && !rd_active && held_q == '0);
      if (window_run && !rd_active) assert (!late_half);
      if (rd_active) begin
        assert (window_run);
        assert (rd_word == (late_half ? WORD_IDX_W'(phase - ReadPhase) : WORD_IDX_W'(phase + 4'd2)));
        assert (rd_base == (late_half ? window_base : prev_base));
      end

      // Lane
      if (u_lane.in_frame_q) begin
        assert (u_lane.word_q >= WORD_IDX_W'(1) && u_lane.word_q <= WORD_IDX_W'(FRAME_WORDS - 1));
      end
      if (u_lane.in_frame_q && u_lane.own_window_q) begin
        assert (window_run);
        assert (u_lane.own_base_q == window_base || (u_lane.own_base_q == prev_base && rd_active));
        assert (frame_start_at <= 5'(SLIP_MAX));
      end

      // Held entries are written and not yet read
      for (int e = 0; e < Depth; e++) begin
        if (held_q[e]) begin
          assert (offset[e] <= PTR_W'(FRAME_WORDS - 1));
          if (owner_q[e] == window_base) begin
            assert (PHASE_W'(offset[e]) < phase);
            assert (5'(offset[e]) + 5'(ReadPhase) >= 5'(phase));
          end else begin
            assert (owner_q[e] == prev_base && rd_active && !late_half);
            assert (5'(offset[e]) >= 5'(phase) + 5'd2);
          end
        end
      end
    end
  end

endmodule
