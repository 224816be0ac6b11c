// Rate counters. Every released crossing counts towards an interval of
// RATE_INTERVAL crossings, an unflagged one in the candidate and fired counts
// and a flagged one in FLAGGED alone. In the release cycle of the crossing that
// completes an interval, the counts move to the snapshot registers and restart.
module ashl_mon_rate
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_reg_request_if.slave req,
    ashl_release_if.mon releases,
    output logic done_o
);

  localparam int unsigned NumCounts = 2 * NUM_TRIG + 3;
  localparam int unsigned PreAccept = 2 * NUM_TRIG;
  localparam int unsigned PostAccept = 2 * NUM_TRIG + 1;
  localparam int unsigned Flagged = 2 * NUM_TRIG + 2;
  localparam int unsigned StatusW = 16;

  // The counts are kept in register order, with PRE and POST of each trigger bit
  // followed by ACCEPT and FLAGGED.
  logic [NumCounts-1:0][RATE_W-1:0] live_q;
  logic [NumCounts-1:0][RATE_W-1:0] live_base;
  logic [NumCounts-1:0][RATE_W-1:0] live_next;
  logic [NumCounts-1:0][RATE_W-1:0] snapshot_q;
  logic [NumCounts-1:0]             increment;
  logic [   RATE_W-1:0]             interval_q;
  logic [   RATE_W-1:0]             last_q;
  logic [   RATE_W-1:0]             elapsed_q;
  logic [   RATE_W-1:0]             elapsed_base;
  logic [  StatusW-1:0]             status_q;
  logic                             counting;
  logic                             flagged;
  logic                             interval_end;
  logic                             interval_write;
  logic                             running_q;
  logic                             soft_reset_start;

  // We count the crossing released in the first cycle of a soft reset as the first
  // of the new interval, because it still leaves the block. Its increment is added
  // to zero, because the live counts still hold the old interval in that cycle.
  assign soft_reset_start = running_q && !dp_rst_ni;
  assign live_base = soft_reset_start ? '0 : live_q;
  assign elapsed_base = soft_reset_start ? '0 : elapsed_q;

  // Increments of one released crossing
  assign counting = releases.valid && (dp_rst_ni || running_q) && interval_q != '0;
  assign flagged = releases.word[12+:FLAG_W] != '0;

  always_comb begin
    increment = '0;
    if (flagged) begin
      increment[Flagged] = 1'b1;
    end else begin
      for (int unsigned b = 0; b < NUM_TRIG; b++) begin
        increment[2*b]   = releases.candidate[b];
        increment[2*b+1] = releases.word[b];
      end
      increment[PreAccept]  = |releases.candidate;
      increment[PostAccept] = releases.word[NUM_TRIG];
    end
  end

  for (genvar k = 0; k < NumCounts; k++) begin : g_next
    assign live_next[k] = live_base[k] + RATE_W'(increment[k]);
  end

  assign interval_end = counting && elapsed_base == last_q;
  assign done_o = interval_end;

  // A write of RATE_INTERVAL restarts the counts after the crossing released in
  // the same cycle has been counted under the old interval.
  assign interval_write = req.req && req.we && req.addr == REG_RATE_INTERVAL;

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
        snapshot_q    <= live_next;
        status_q  <= status_q + 1'b1;
        live_q    <= '0;
        elapsed_q <= '0;
      end else if (counting) begin
        live_q    <= live_next;
        elapsed_q <= elapsed_base + 1'b1;
      end else if (soft_reset_start) begin
        live_q    <= '0;
        elapsed_q <= '0;
      end

      if (interval_write) begin
        interval_q <= req.wdata[RATE_W-1:0];
        last_q     <= req.wdata[RATE_W-1:0] - 1'b1;
      end

      if (interval_write) begin
        live_q    <= '0;
        elapsed_q <= '0;
      end
    end
  end

  // Register page
  logic                  known;
  logic [AXI_DATA_W-1:0] read_data;

  always_comb begin
    known     = 1'b1;
    read_data = '0;
    if (req.addr < REG_RATE_PRE_ACCEPT) begin
      read_data[RATE_W-1:0] = snapshot_q[req.addr[5:2]];
    end else begin
      unique case (req.addr)
        REG_RATE_PRE_ACCEPT: read_data[RATE_W-1:0] = snapshot_q[PreAccept];
        REG_RATE_POST_ACCEPT: read_data[RATE_W-1:0] = snapshot_q[PostAccept];
        REG_RATE_FLAGGED: read_data[RATE_W-1:0] = snapshot_q[Flagged];
        REG_RATE_INTERVAL: read_data[RATE_W-1:0] = interval_q;
        REG_RATE_STATUS: read_data[StatusW-1:0] = status_q;
        default: known = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req.ack <= 1'b0;
      req.err <= 1'b0;
    end else begin
      req.ack <= req.req && known;
      req.err <= req.req && !known;
    end
  end

  always_ff @(posedge clk_i) begin
    req.rdata <= read_data;
  end

endmodule
