// Track statistics. Every released frame counts towards an interval of
// STAT_INTERVAL frames and adds its numbers to the live counts. In the release
// cycle of the frame that completes an interval the counts move to the
// snapshot registers and restart, as the classifier's rate counters do.
module ashl_trk_regs_stat
  import ashl_pkg::COUNTER_W;
  import ashl_trk_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                dp_rst_ni,
           ashl_trk_release_if.snk                              frames,
    input  logic                                                interval_write_i,
    input  logic                   [INTERVAL_W-1:0]             interval_i,
    output logic                   [INTERVAL_W-1:0]             interval_o,
    output logic                   [ COUNTER_W-1:0]             status_o,
    output logic                   [ NUM_STATS-1:0][STAT_W-1:0] snapshot_o,
    output logic                                                done_o
);

  logic [NUM_STATS-1:0][STAT_W-1:0] live_q;
  logic [NUM_STATS-1:0][STAT_W-1:0] live_base;
  logic [NUM_STATS-1:0][STAT_W-1:0] live_next;
  logic [NUM_STATS-1:0][STAT_W-1:0] snapshot_q;
  logic [NUM_STATS-1:0][STAT_W-1:0] increment;
  logic [INTERVAL_W-1:0] interval_q;
  logic [INTERVAL_W-1:0] last_q;
  logic [INTERVAL_W-1:0] elapsed_q;
  logic [INTERVAL_W-1:0] elapsed_base;
  logic [COUNTER_W-1:0] status_q;
  logic running_q;
  logic soft_reset_start;
  logic counting;
  logic counted;
  logic interval_end;

  // We count the frame released in the first cycle of a soft reset as the first
  // of the new interval, because it still leaves the block. Its numbers are added
  // to zero, because the live counts still hold the old interval in that cycle.
  assign soft_reset_start = running_q && !dp_rst_ni;
  assign live_base = soft_reset_start ? '0 : live_q;
  assign elapsed_base = soft_reset_start ? '0 : elapsed_q;

  // Numbers of one released frame, a default frame adds to DEFAULT alone
  assign counting = frames.valid && (dp_rst_ni || running_q) && interval_q != '0;
  assign counted = !frames.ctx.flags[FLAG_DEFAULT];

  always_comb begin
    increment = '0;
    if (counted) begin
      increment[STAT_STUBS] = STAT_W'(frames.ctx.counts.stubs);
      increment[STAT_DROPPED] = STAT_W'(frames.ctx.counts.drop_list);
      increment[STAT_ROADS] = STAT_W'(frames.ctx.counts.roads);
      increment[STAT_FITS] = STAT_W'(frames.ctx.counts.fits);
      increment[STAT_TRACKS] = STAT_W'(frames.tracks);
      increment[STAT_TRUNC] = STAT_W'(frames.ctx.flags[FLAG_TRUNC]);
    end
    increment[STAT_DEFAULT] = STAT_W'(!counted);
  end

  for (genvar k = 0; k < NUM_STATS; k++) begin : g_next
    if (k == STAT_DROPPED) begin : g_dropped
      // DROPPED adds three drop counts per frame. A carry-save row folds the
      // layer and range drops into the list drops and the live count, so one
      // carry-propagate add of 32 bits is left in the stage.
      logic [STAT_W-1:0] drop_layer;
      logic [STAT_W-1:0] drop_range;
      logic [STAT_W-1:0] fold_sum;
      logic [STAT_W-1:0] fold_carry;
      logic [STAT_W-1:0] sum;
      logic [STAT_W-1:0] carry;

      assign drop_layer = counted ? STAT_W'(frames.ctx.counts.drop_layer) : '0;
      assign drop_range = counted ? STAT_W'(frames.ctx.counts.drop_range) : '0;
      assign fold_sum = drop_layer ^ drop_range ^ increment[k];
      assign fold_carry = ((drop_layer & drop_range) | (increment[k] & (drop_layer | drop_range))) << 1;
      assign sum = live_base[k] ^ fold_sum ^ fold_carry;
      assign carry = ((live_base[k] & fold_sum) | (fold_carry & (live_base[k] | fold_sum))) << 1;
      assign live_next[k] = sum + carry;
    end else begin : g_plain
      assign live_next[k] = live_base[k] + increment[k];
    end
  end

  assign interval_end = counting && elapsed_base == last_q;
  assign done_o = interval_end;

  // A write of STAT_INTERVAL restarts the counts after the frame released in the
  // same cycle has been counted under the old interval.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q     <= '0;
      elapsed_q  <= '0;
      snapshot_q <= '0;
      status_q   <= '0;
      interval_q <= '0;
      last_q     <= '0;
      running_q  <= 1'b0;
    end else begin
      running_q <= dp_rst_ni;

      if (interval_end) begin
        snapshot_q <= live_next;
        status_q   <= status_q + 1'b1;
        live_q     <= '0;
        elapsed_q  <= '0;
      end else if (counting) begin
        live_q    <= live_next;
        elapsed_q <= elapsed_base + 1'b1;
      end else if (soft_reset_start) begin
        live_q    <= '0;
        elapsed_q <= '0;
      end

      if (interval_write_i) begin
        interval_q <= interval_i;
        last_q     <= interval_i - 1'b1;
        live_q     <= '0;
        elapsed_q  <= '0;
      end
    end
  end

  assign interval_o = interval_q;
  assign status_o   = status_q;
  assign snapshot_o = snapshot_q;

endmodule
