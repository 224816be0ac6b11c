// Bank swap of a model store. An arm through SWAP_CTRL waits for the slot whose
// sequencer ID matches, that slot starts with the other bank, and the old bank then
// drains for DRAIN_CYCLES. NOW swaps at once in soft reset, and a soft reset cancels
// an armed swap and ends a drain.
module ashl_swap_ctl
  import ashl_pkg::XID_W;
  import ashl_pkg::AXI_DATA_W;
  import ashl_pkg::SWAP_MIN_AHEAD;
#(
    parameter int unsigned DRAIN_CYCLES = ashl_pkg::DRAIN_CYCLES
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  soft_reset_i,
    input  logic                  seq_locked_i,
    input  logic                  slot_start_i,
    input  logic [     XID_W-1:0] slot_xid_i,
    input  logic                  ctrl_write_i,
    input  logic [AXI_DATA_W-1:0] ctrl_wdata_i,
    input  logic                  data_write_i,
    output logic                  ctrl_refused_o,
    output logic                  write_locked_o,
    output logic                  read_locked_o,
    output logic                  tag_o,
    output logic                  active_o,
    output logic                  armed_o,
    output logic                  draining_o,
    output logic [     XID_W-1:0] arm_xid_o,
    output logic [     XID_W-1:0] last_swap_xid_o,
    output logic                  done_o,
    output logic                  shadow_refused_o,
    output logic                  cancelled_o
);

  localparam int unsigned DrainW = $clog2(DRAIN_CYCLES);
  localparam int unsigned ArmBit = 30;
  localparam int unsigned NowBit = 31;

  logic active_q;
  logic armed_q;
  logic draining_q;
  logic [XID_W-1:0] arm_xid_q;
  logic [XID_W-1:0] last_swap_xid_q;
  logic [XID_W-1:0] slot_xid_q;
  logic [1:0] locked_delay_q;
  logic [DrainW-1:0] drain_count_q;
  logic shadow_refused_q;
  logic cancelled_q;
  logic done_q;

  logic swap_arm;
  logic swap_now;
  logic arm_refused;
  logic now_refused;
  logic [XID_W-1:0] arm_distance;
  logic slot_match;

  // SWAP_CTRL rules
  assign swap_arm = ctrl_write_i && ctrl_wdata_i[ArmBit];
  assign swap_now = ctrl_write_i && ctrl_wdata_i[NowBit];
  assign arm_distance = ctrl_wdata_i[XID_W-1:0] - slot_xid_q;
  assign arm_refused = swap_now || !locked_delay_q[1] || soft_reset_i || armed_q || draining_q
                     || arm_distance < XID_W'(SWAP_MIN_AHEAD) || arm_distance[XID_W-1];
  assign now_refused = swap_arm || !soft_reset_i || armed_q || draining_q;
  assign ctrl_refused_o = (swap_arm && arm_refused) || (swap_now && now_refused);

  // Shadow bank access
  assign write_locked_o = armed_q || draining_q;
  // Refuse a read judged in the swap cycle too, because it would reach the bank that turns active.
  assign read_locked_o = draining_q || slot_match;

  // Swap and drain
  assign slot_match = armed_q && !soft_reset_i && slot_start_i && slot_xid_i == arm_xid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      armed_q          <= 1'b0;
      draining_q       <= 1'b0;
      arm_xid_q        <= '0;
      last_swap_xid_q  <= '0;
      slot_xid_q       <= '0;
      locked_delay_q   <= '0;
      drain_count_q    <= '0;
      shadow_refused_q <= 1'b0;
      cancelled_q      <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      shadow_refused_q <= 1'b0;
      cancelled_q      <= 1'b0;
      done_q           <= 1'b0;

      if (slot_start_i) slot_xid_q <= slot_xid_i;

      // We judge an arm against the lock as it was two cycles earlier (cycle A + 1 of the
      // write). The first ID of a new lock reaches slot_xid_q only in M + 2, and until then
      // slot_xid_q still holds the ID from before the reset.
      locked_delay_q <= {locked_delay_q[0], seq_locked_i};

      // Swap requests
      if (swap_arm && !arm_refused) begin
        armed_q   <= 1'b1;
        arm_xid_q <= ctrl_wdata_i[XID_W-1:0];
      end
      if (swap_now && !now_refused) active_q <= !active_q;
      if (data_write_i && (armed_q || draining_q)) begin
        armed_q          <= 1'b0;
        shadow_refused_q <= 1'b1;
      end

      // A matching slot wins over a disarm, because it has already been given the new bank.
      if (soft_reset_i) begin
        if (armed_q) cancelled_q <= 1'b1;
        if (draining_q) done_q <= 1'b1;
        armed_q    <= 1'b0;
        draining_q <= 1'b0;
      end else if (slot_match) begin
        active_q        <= !active_q;
        armed_q         <= 1'b0;
        draining_q      <= 1'b1;
        last_swap_xid_q <= slot_xid_i;
        drain_count_q   <= DrainW'(DRAIN_CYCLES - 2);
      end else if (draining_q) begin
        drain_count_q <= drain_count_q - 1'b1;
        if (drain_count_q == '0) begin
          draining_q <= 1'b0;
          done_q     <= 1'b1;
        end
      end
    end
  end

  // Keep the tag combinational so that the matching slot gets the new bank as it starts.
  assign tag_o = active_q ^ slot_match;
  assign active_o = active_q;

  // Status and events
  assign armed_o = armed_q;
  assign draining_o = draining_q;
  assign arm_xid_o = arm_xid_q;
  assign last_swap_xid_o = last_swap_xid_q;
  assign done_o = done_q;
  assign shadow_refused_o = shadow_refused_q;
  assign cancelled_o = cancelled_q;

endmodule
