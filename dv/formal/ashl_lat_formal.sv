// Latency controller with its environment, for the lat proof
module ashl_lat_formal
  import ashl_pkg::*;
(
    input logic             clk_i,
    input logic             dp_rst_ni,
    input logic             t0_i,
    input logic [XID_W-1:0] xid_i,
    input cfg_t             cfg_i,
    input logic [      6:0] push_at_i,
    input logic             pick_i
);

  ashl_csr_if csr ();
  ashl_seq_if seq ();
  ashl_dec_if dec ();
  ashl_rel_if rel ();

  logic                  dec_valid;
  logic [DEC_WORD_W-1:0] dec_word;
  logic                  mon_valid;
  logic                  mon_sop;
  logic [     MON_W-1:0] mon_data;

  assign csr.cfg = cfg_i;
  assign seq.t0  = t0_i;
  assign seq.xid = xid_i;

  ashl_lat u_lat (
      .clk_i      (clk_i),
      .dp_rst_ni  (dp_rst_ni),
      .csr        (csr),
      .seq        (seq),
      .dec        (dec),
      .dec_valid_o(dec_valid),
      .dec_word_o (dec_word),
      .mon_valid_o(mon_valid),
      .mon_sop_o  (mon_sop),
      .mon_data_o (mon_data),
      .rel        (rel)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!dp_rst_ni);
  end

  // Marker spacing: two T0 strobes are at least one slot apart
  logic [3:0] since_t0_q;

  always_ff @(posedge clk_i) begin
    if (t0_i) begin
      since_t0_q <= 4'd1;
    end else if (since_t0_q != 4'(SLOT_CYCLES)) begin
      since_t0_q <= since_t0_q + 4'd1;
    end
  end

  always_comb begin
    if (!started_q) assume (since_t0_q == 4'(SLOT_CYCLES));
    if (t0_i) assume (since_t0_q == 4'(SLOT_CYCLES));
  end

  // Latency and push point are written only in soft reset
  cfg_t       cfg_q;
  logic [6:0] push_at_q;

  always_ff @(posedge clk_i) begin
    cfg_q     <= cfg_i;
    push_at_q <= push_at_i;
  end

  always_comb begin
    assume (cfg_i.latency >= LAT_W'(L_MIN) && cfg_i.latency <= LAT_W'(L_MAX));
    assume (push_at_i >= 7'(L_MIN - LAT_LAT) && push_at_i <= 7'(L_MIN_CASC_BASE + CASC_WAIT_MAX - LAT_LAT));
    assume (8'(push_at_i) + 8'(LAT_LAT) <= cfg_i.latency);
    if (started_q && dp_rst_ni) assume (cfg_i == cfg_q && push_at_i == push_at_q);
  end

  // Pipeline model: every T0 yields one decision with its ID, push_at cycles later
  localparam int unsigned FlightPtrW = 4;

  logic [     LAT_W-1:0] stamp_q;
  logic [     LAT_W-1:0] flight_stamp_q [2**FlightPtrW];
  logic [     XID_W-1:0] flight_xid_q   [2**FlightPtrW];
  logic [  FlightPtrW:0] flight_write_q;
  logic [  FlightPtrW:0] flight_read_q;
  logic [FlightPtrW-1:0] flight_head;
  logic                  flight_out;

  assign flight_head = flight_read_q[FlightPtrW-1:0];
  assign flight_out  = flight_write_q != flight_read_q
      && stamp_q - flight_stamp_q[flight_head] == LAT_W'(push_at_i);

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      stamp_q        <= '0;
      flight_write_q <= '0;
      flight_read_q  <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
      if (t0_i) begin
        flight_write_q <= flight_write_q + 1'b1;
      end
      if (flight_out) begin
        flight_read_q <= flight_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_i) begin
      flight_stamp_q[flight_write_q[FlightPtrW-1:0]] <= stamp_q;
      flight_xid_q[flight_write_q[FlightPtrW-1:0]]   <= xid_i;
    end
  end

  always_comb begin
    dec.valid     = flight_out;
    dec.ctx       = '0;
    dec.ctx.xid   = flight_xid_q[flight_head];
    dec.gen       = '0;
    dec.trig      = '0;
    dec.accept    = 1'b0;
    dec.candidate = '0;
    dec.score     = '0;
    dec.out       = '0;
  end

  // One tracked cycle: its T0 and ID must come out exactly L cycles later
  logic             track_q;
  logic             track_t0_q;
  logic [XID_W-1:0] track_xid_q;
  logic [LAT_W-1:0] track_age_q;
  logic [LAT_W-1:0] track_due_q;
  logic [      4:0] track_entry_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      track_q     <= 1'b0;
      track_t0_q  <= 1'b0;
      track_age_q <= '0;
    end else if (!track_q && pick_i) begin
      track_q       <= 1'b1;
      track_t0_q    <= t0_i;
      track_xid_q   <= xid_i;
      track_age_q   <= LAT_W'(1);
      track_due_q   <= u_lat.slot_in.due;
      track_entry_q <= u_lat.u_slot_fifo.write_q;
    end else if (track_q && track_age_q <= cfg_i.latency) begin
      track_age_q <= track_age_q + 1'b1;
    end
  end

  // Queue contents by entry. The slot queue, the decision queue and the
  // crossings in flight share their entry numbers: a slot's decision is
  // pushed to the entry of its slot.
  localparam int unsigned DecW = $bits(
      xing_ctx_t
  ) + GEN_W + 2 * NUM_TRIG + 1 + NUM_CLASSES * (SCORE_W + OUT_W);

  logic [      4:0] slot_read;
  logic [      4:0] slot_write;
  logic [      4:0] dec_read;
  logic [      4:0] dec_write;
  logic [      4:0] slot_count;
  logic [      4:0] dec_count;
  logic [      4:0] flight_count;
  logic [LAT_W-1:0] slot_left    [16];
  logic [XID_W-1:0] slot_xid     [16];
  logic [XID_W-1:0] dec_xid      [16];
  logic [LAT_W-1:0] flight_age   [16];
  logic [      3:0] position     [16];
  logic [LAT_W-1:0] newest_left;

  assign slot_read    = u_lat.u_slot_fifo.read_q;
  assign slot_write   = u_lat.u_slot_fifo.write_q;
  assign dec_read     = u_lat.u_dec_fifo.read_q;
  assign dec_write    = u_lat.u_dec_fifo.write_q;
  assign slot_count   = slot_write - slot_read;
  assign dec_count    = dec_write - dec_read;
  assign flight_count = flight_write_q - flight_read_q;
  assign newest_left  = u_lat.u_slot_fifo.entry_q[4'(slot_write-5'd1)][LAT_W-1:0] - u_lat.now_q;

  always_comb begin
    for (int e = 0; e < 16; e++) begin
      slot_left[e]  = u_lat.u_slot_fifo.entry_q[e][LAT_W-1:0] - u_lat.now_q;
      slot_xid[e]   = u_lat.u_slot_fifo.entry_q[e][LAT_W+:XID_W];
      dec_xid[e]    = u_lat.u_dec_fifo.entry_q[e][DecW-1-:XID_W];
      flight_age[e] = stamp_q - flight_stamp_q[e];
      position[e]   = 4'(e) - slot_read[3:0];
    end
  end

  // Everything is checked as one property, so that the invariants below,
  // which make it inductive, are proved together with it.
  logic holds;

  always_comb begin
    holds = 1'b1;

    // Release exactly L cycles after the tracked cycle, with its ID
    if (track_q && track_age_q == cfg_i.latency) begin
      holds &= dec_valid == track_t0_q;
      if (track_t0_q) holds &= dec_word[DEC_WORD_W-1-:XID_W] == track_xid_q;
    end

    // No overflow, and the head decision is always the due slot's
    holds &= !(u_lat.slot_push && u_lat.u_slot_fifo.full && !u_lat.slot_pop);
    holds &= !(u_lat.dec_push && u_lat.u_dec_fifo.full && !u_lat.dec_pop);
    if (!u_lat.dec_empty) begin
      holds &= !u_lat.slot_empty && u_lat.dec_head.ctx.xid == u_lat.slot_head.xid;
    end
    if (u_lat.slot_pop) holds &= u_lat.matched;

    // Pointers and counts
    holds &= stamp_q == u_lat.now_q;
    holds &= dec_read == slot_read && flight_write_q == slot_write && flight_read_q == dec_write;
    holds &= slot_count <= 5'd16 && dec_count <= 5'd16;
    holds &= 6'(slot_count) == 6'(dec_count) + 6'(flight_count);
    if (slot_count != '0) holds &= newest_left + LAT_W'(since_t0_q) <= cfg_i.latency - LAT_W'(1);

    // Waiting slots are due within L and at least one slot apart, with a
    // decision in the queue or a crossing in flight for each
    for (int e = 0; e < 16; e++) begin
      if (5'(position[e]) < slot_count) begin
        holds &= slot_left[e] <= cfg_i.latency - LAT_W'(2);
        holds &= 10'(slot_left[e]) + 10'(SLOT_CYCLES) * 10'(slot_count - 5'd1 - 5'(position[e]))
            <= 10'(newest_left);
        if (5'(position[e]) + 5'd1 < slot_count) begin
          holds &= slot_left[(e+1)%16] >= slot_left[e] + LAT_W'(SLOT_CYCLES);
        end
        if (5'(position[e]) < dec_count) begin
          holds &= dec_xid[e] == slot_xid[e];
        end else begin
          holds &= flight_xid_q[e] == slot_xid[e];
          holds &= flight_age[e] >= LAT_W'(1) && flight_age[e] <= LAT_W'(push_at_i);
          holds &= slot_left[e] == cfg_i.latency - LAT_W'(1) - flight_age[e];
        end
      end
    end

    // Tracked cycle: its slot waits in the queue, or no slot is due with it
    if (track_q) holds &= track_age_q != '0 && track_age_q <= cfg_i.latency + LAT_W'(1);
    if (track_q && track_age_q < cfg_i.latency) begin
      holds &= track_due_q - u_lat.now_q == cfg_i.latency - LAT_W'(1) - track_age_q;
      if (track_t0_q) begin
        holds &= 5'(position[track_entry_q[3:0]]) < slot_count;
        holds &= slot_xid[track_entry_q[3:0]] == track_xid_q;
        holds &= slot_left[track_entry_q[3:0]] == track_due_q - u_lat.now_q;
      end else begin
        for (int e = 0; e < 16; e++) begin
          if (5'(position[e]) < slot_count) holds &= slot_left[e] != track_due_q - u_lat.now_q;
        end
      end
    end
  end

  always_comb begin
    if (started_q && dp_rst_ni) assert (holds);
  end

endmodule
