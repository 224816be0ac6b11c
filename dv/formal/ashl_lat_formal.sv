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
    input logic [      4:0] push_quot_i,
    input logic [      3:0] push_rem_i,
    input logic [      4:0] lat_quot_i,
    input logic [      3:0] lat_rem_i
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
  logic running;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign running = started_q && dp_rst_ni;

  always_comb begin
    if (!started_q) assume (!dp_rst_ni);
  end

  // T0 history: cycles since the last T0, its ID and the T0 count so far
  localparam int unsigned CountW = 5;
  localparam logic [CountW-1:0] CountTop = CountW'(17);

  logic [       3:0] since_t0_q;
  logic [ XID_W-1:0] last_xid_q;
  logic [CountW-1:0] t0_count_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      since_t0_q <= 4'(SLOT_CYCLES);
      t0_count_q <= '0;
    end else if (t0_i) begin
      since_t0_q <= 4'd1;
      if (t0_count_q != CountTop) t0_count_q <= t0_count_q + 1'b1;
    end else if (since_t0_q != 4'(SLOT_CYCLES)) begin
      since_t0_q <= since_t0_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_i) last_xid_q <= xid_i;
  end

  // After the first T0 the sequencer strobes T0 once per slot with the next ID
  always_comb begin
    if (running && t0_i) assume (since_t0_q == 4'(SLOT_CYCLES));
    if (running && t0_count_q != '0) begin
      assume (t0_i == (since_t0_q == 4'(SLOT_CYCLES)));
      if (t0_i) assume (xid_i == last_xid_q + 1'b1);
    end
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
    if (running) assume (cfg_i == cfg_q && push_at_i == push_at_q);
  end

  // The T0 that is n slots older than the last one is since_t0_q + 11 n
  // cycles old. The split A = 11 q + r of the push point and of L comes in as
  // free inputs tied down by assumptions, to keep division out of the model.
  always_comb begin
    assume (push_rem_i < 4'(SLOT_CYCLES) && lat_rem_i < 4'(SLOT_CYCLES));
    assume (9'(push_at_i) == 9'(SLOT_CYCLES) * 9'(push_quot_i) + 9'(push_rem_i));
    assume (9'(cfg_i.latency) == 9'(SLOT_CYCLES) * 9'(lat_quot_i) + 9'(lat_rem_i));
  end

  function automatic logic [4:0] slots_back(input logic [4:0] quot, input logic [3:0] rem);
    return (rem == '0) ? quot - 5'd1 : quot;
  endfunction

  function automatic logic phase_fits(input logic [3:0] rem, input logic [3:0] since);
    return (rem == '0) ? since == 4'(SLOT_CYCLES) : since == rem;
  endfunction

  // Pipeline model: the decision of every T0 comes push_at cycles later with its ID
  logic [4:0] push_back;
  logic       push_now;

  assign push_back = slots_back(push_quot_i, push_rem_i);
  assign push_now  = phase_fits(push_rem_i, since_t0_q) && 5'(push_back) < t0_count_q;

  always_comb begin
    dec.valid     = running && push_now;
    dec.ctx       = '0;
    dec.ctx.xid   = last_xid_q - XID_W'(push_back);
    dec.gen       = '0;
    dec.trig      = '0;
    dec.accept    = 1'b0;
    dec.candidate = '0;
    dec.score     = '0;
    dec.out       = '0;
  end

  // Expected release: the T0 exactly L cycles old
  logic [4:0] release_back;
  logic       release_due;

  assign release_back = slots_back(lat_quot_i, lat_rem_i);
  assign release_due  = phase_fits(lat_rem_i, since_t0_q) && release_back < t0_count_q;

  // Properties
  always_comb begin
    if (running) begin
      assert (dec_valid == release_due);
      if (release_due) assert (dec_word[DEC_WORD_W-1-:XID_W] == last_xid_q - XID_W'(release_back));
      assert (!(u_lat.slot_push && u_lat.u_slot_fifo.full && !u_lat.slot_pop));
      assert (!(u_lat.dec_push && u_lat.u_dec_fifo.full && !u_lat.dec_pop));
      if (!u_lat.dec_empty) assert (!u_lat.slot_empty && u_lat.dec_head.ctx.xid == u_lat.slot_head.xid);
      if (u_lat.slot_pop) assert (u_lat.matched);
    end
  end

  // Invariants for the induction. The waiting slots are the T0s younger
  // than L - 1 cycles, so their number follows from the phase. Neighbouring
  // slots are one slot and one ID apart, the newest is the last T0 and the
  // oldest is either the first T0 since reset or the one whose phase is due.
  // Only the first T0 is placed with a product of a count and 11, and the
  // other slots follow from their neighbours.
  localparam int unsigned DecW = $bits(
      xing_ctx_t
  ) + GEN_W + 2 * NUM_TRIG + 1 + NUM_CLASSES * (SCORE_W + OUT_W);

  logic [LAT_W-1:0] first_left_q;

  always_ff @(posedge clk_i) begin
    if (t0_i && t0_count_q == '0) begin
      first_left_q <= cfg_i.latency - LAT_W'(2);
    end else begin
      first_left_q <= first_left_q - 1'b1;
    end
  end

  function automatic logic [4:0] count_upto(input logic [4:0] quot, input logic [3:0] rem,
                                            input logic [3:0] since);
    return (since <= rem) ? quot + 5'd1 : quot;
  endfunction

  logic [      4:0] slot_read;
  logic [      4:0] slot_write;
  logic [      4:0] dec_read;
  logic [      4:0] dec_write;
  logic [      4:0] slot_count;
  logic [      4:0] dec_count;
  logic [      4:0] slot_cap;
  logic [      4:0] push_cap;
  logic [      4:0] slot_expect;
  logic [      4:0] undecided;
  logic [LAT_W-1:0] head_left;
  logic [LAT_W-1:0] phase_left;
  logic [      3:0] newest;
  logic [      3:0] position    [16];
  logic [LAT_W-1:0] slot_due    [16];
  logic [XID_W-1:0] slot_xid    [16];
  logic [XID_W-1:0] dec_xid     [16];

  assign slot_read  = u_lat.u_slot_fifo.read_q;
  assign slot_write = u_lat.u_slot_fifo.write_q;
  assign dec_read   = u_lat.u_dec_fifo.read_q;
  assign dec_write  = u_lat.u_dec_fifo.write_q;
  assign slot_count = slot_write - slot_read;
  assign dec_count  = dec_write - dec_read;
  assign newest     = slot_write[3:0] - 4'd1;

  // Slots with an age up to L - 1, and decisions pushed for ages above push_at
  assign slot_cap = (lat_rem_i == '0) ? count_upto(lat_quot_i - 5'd1, 4'd10, since_t0_q)
                                      : count_upto(lat_quot_i, lat_rem_i - 4'd1, since_t0_q);
  assign push_cap = count_upto(push_quot_i, push_rem_i, since_t0_q);
  assign slot_expect = (t0_count_q < slot_cap) ? t0_count_q : slot_cap;
  assign undecided = (t0_count_q < push_cap) ? t0_count_q : push_cap;

  // Cycles left to the oldest slot once the queue is full for this L
  assign head_left = u_lat.slot_head.due - u_lat.now_q;
  always_comb begin
    if (since_t0_q < lat_rem_i) begin
      phase_left = LAT_W'(lat_rem_i - since_t0_q - 4'd1);
    end else if (5'(since_t0_q) < 5'(lat_rem_i) + 5'(SLOT_CYCLES)) begin
      phase_left = LAT_W'(5'(lat_rem_i) + 5'(SLOT_CYCLES) - 5'(since_t0_q) - 5'd1);
    end else begin
      phase_left = LAT_W'(SLOT_CYCLES - 1);
    end
  end

  always_comb begin
    for (int e = 0; e < 16; e++) begin
      position[e] = 4'(e) - slot_read[3:0];
      slot_due[e] = u_lat.u_slot_fifo.entry_q[e][LAT_W-1:0];
      slot_xid[e] = u_lat.u_slot_fifo.entry_q[e][LAT_W+:XID_W];
      dec_xid[e]  = u_lat.u_dec_fifo.entry_q[e][DecW-1-:XID_W];
    end
  end

  always_comb begin
    if (running) begin
      assert (since_t0_q >= 4'd1 && since_t0_q <= 4'(SLOT_CYCLES));
      assert (t0_count_q <= CountTop);
      assert (dec_read == slot_read);
      assert (slot_count == slot_expect);
      assert (dec_count == slot_count - undecided);

      if (slot_count != '0) begin
        assert (slot_due[newest] - u_lat.now_q == cfg_i.latency - LAT_W'(1) - LAT_W'(since_t0_q));
        assert (slot_xid[newest] == last_xid_q);
      end
      if (t0_count_q != '0 && t0_count_q <= 5'd16) begin
        assert (first_left_q == 8'(10'(cfg_i.latency) - 10'd1 - 10'(since_t0_q)
            - 10'(SLOT_CYCLES) * 10'(t0_count_q - 5'd1)));
      end
      if (slot_count != '0) begin
        if (slot_count == t0_count_q) assert (head_left == first_left_q);
        else assert (head_left == phase_left);
      end

      for (int e = 0; e < 16; e++) begin
        if (5'(position[e]) + 5'd1 < slot_count) begin
          assert (slot_due[(e+1)%16] == slot_due[e] + LAT_W'(SLOT_CYCLES));
          assert (slot_xid[(e+1)%16] == slot_xid[e] + 1'b1);
        end
        if (5'(position[e]) < dec_count) begin
          assert (dec_xid[e] == slot_xid[e]);
        end
      end
    end
  end

endmodule
