// Latency controller at a reduced size with its environment, for the lat proof
module ashl_lat_formal
  import ashl_pkg::*;
#(
    parameter int unsigned SLOT_LEN    = 3,
    parameter int unsigned LATENCY_MAX = 12,
    parameter int unsigned ID_W        = 4
) (
    input logic                                clk_i,
    input logic                                dp_rst_ni,
    input logic                                t0_i,
    input logic [       ID_W-1:0]              xid_i,
    input cfg_t                                cfg_i,
    input logic [            7:0]              push_at_i,
    input logic                                skip_i,
    input logic                                slip_i,
    input logic [       ID_W-1:0]              slip_xid_i,
    input logic                                bank_i,
    input logic [     FLAG_W-1:0]              flags_i,
    input logic                                sbe_i,
    input logic [      GEN_W-1:0]              gen_i,
    input logic [   NUM_TRIG-1:0]              trig_i,
    input logic                                accept_i,
    input logic [   NUM_TRIG-1:0]              candidate_i,
    input logic [NUM_CLASSES-1:0][SCORE_W-1:0] score_i,
    input logic [NUM_CLASSES-1:0][  OUT_W-1:0] out_i
);

  // Sizes as the controller derives them
  localparam int unsigned Waiting = (LATENCY_MAX + SLOT_LEN - 2) / SLOT_LEN;
  localparam int unsigned Depth = 2 ** $clog2(Waiting);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountTop = Waiting + 1;
  localparam int unsigned CountW = $clog2(CountTop + 1);
  localparam int unsigned SinceW = $clog2(SLOT_LEN + 1);
  localparam int unsigned DueW = $clog2(LATENCY_MAX + 1);

  ashl_csr_if csr ();
  ashl_seq_if seq ();
  ashl_dec_if dec ();
  ashl_release_if releases ();

  logic                  dec_valid;
  logic [DEC_WORD_W-1:0] dec_word;
  logic                  mon_valid;
  logic                  mon_sop;
  logic [     MON_W-1:0] mon_data;

  assign csr.cfg = cfg_i;
  assign seq.t0  = t0_i;
  assign seq.xid = XID_W'(xid_i);

  ashl_lat #(
      .SLOT_LEN   (SLOT_LEN),
      .LATENCY_MAX(LATENCY_MAX),
      .ID_W       (ID_W)
  ) u_lat (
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
      .releases   (releases)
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
  logic [SinceW-1:0] since_q;
  logic [  ID_W-1:0] last_xid_q;
  logic [CountW-1:0] t0_count_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      since_q    <= SinceW'(SLOT_LEN);
      t0_count_q <= '0;
    end else if (t0_i) begin
      since_q <= SinceW'(1);
      if (t0_count_q != CountW'(CountTop)) t0_count_q <= t0_count_q + 1'b1;
    end else if (since_q != SinceW'(SLOT_LEN)) begin
      since_q <= since_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_i) last_xid_q <= xid_i;
  end

  // After the first T0 the sequencer strobes T0 once per slot with the next ID
  always_comb begin
    if (running && t0_i) assume (since_q == SinceW'(SLOT_LEN));
    if (running && t0_count_q != '0) begin
      assume (t0_i == (since_q == SinceW'(SLOT_LEN)));
      if (t0_i) assume (xid_i == last_xid_q + 1'b1);
    end
  end

  // Latency and push point are written only in reset
  cfg_t       cfg_q;
  logic [7:0] push_at_q;
  logic [7:0] latency;
  logic [7:0] push_at;

  always_ff @(posedge clk_i) begin
    cfg_q     <= cfg_i;
    push_at_q <= push_at_i;
  end

  assign latency = 8'(cfg_i.latency);
  assign push_at = push_at_i;

  always_comb begin
    assume (latency >= 8'd3 && latency <= 8'(LATENCY_MAX));
    assume (push_at >= 8'd1 && push_at <= latency - 8'd2);
    if (running) assume (cfg_i == cfg_q && push_at_i == push_at_q);
  end

  // The T0 k slots before the last one is since_q + k * SLOT_LEN cycles old
  function automatic logic [7:0] age(input int k);
    return 8'(since_q) + 8'(k * SLOT_LEN);
  endfunction

  function automatic logic [ID_W-1:0] xid_back(input logic [7:0] k);
    return last_xid_q - ID_W'(k);
  endfunction

  // T0s now waiting, now due and now at the push point
  logic signed [7:0] push_back;
  logic signed [7:0] release_back;
  logic        [7:0] slot_expect;
  logic        [7:0] dec_expect;

  always_comb begin
    push_back    = -1;
    release_back = -1;
    slot_expect  = 0;
    dec_expect   = 0;
    for (int k = 0; k < CountTop; k++) begin
      if (CountW'(k) < t0_count_q) begin
        if (age(k) == push_at) push_back = 8'(k);
        if (age(k) == latency) release_back = 8'(k);
        if (age(k) < latency) slot_expect++;
        if (age(k) > push_at && age(k) < latency) dec_expect++;
      end
    end
  end

  // Pipeline model, in which the decision of every T0 arrives at the push
  // point with its ID. Unless the environment stays faithful, a decision can be left out
  // or carry another ID.
  logic faithful_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      faithful_q <= 1'b1;
    end else if (push_back >= 0 && (skip_i || slip_i)) begin
      faithful_q <= 1'b0;
    end
  end

  always_comb begin
    assume (!flags_i[FLAG_MISSING] && !flags_i[FLAG_W-1]);
    dec.valid     = running && push_back >= 0 && !skip_i;
    dec.ctx.xid   = XID_W'(slip_i ? slip_xid_i : xid_back(push_back));
    dec.ctx.bank  = bank_i;
    dec.ctx.flags = flags_i;
    dec.ctx.sbe   = sbe_i;
    dec.gen       = gen_i;
    dec.trig      = trig_i;
    dec.accept    = accept_i;
    dec.candidate = candidate_i;
    dec.score     = score_i;
    dec.out       = out_i;
  end

  // Queue contents, with the crossing ID at the top of a decision entry
  localparam int unsigned DecW = ID_W + FLAG_W + 3 + GEN_W + 2 * NUM_TRIG
      + NUM_CLASSES * (SCORE_W + OUT_W);

  logic [PtrW:0] slot_read;
  logic [PtrW:0] slot_write;
  logic [PtrW:0] dec_read;
  logic [PtrW:0] dec_write;

  assign slot_read  = u_lat.u_slot_fifo.read_q;
  assign slot_write = u_lat.u_slot_fifo.write_q;
  assign dec_read   = u_lat.u_dec_fifo.read_q;
  assign dec_write  = u_lat.u_dec_fifo.write_q;

  // Slots from the newest back, decisions from the head on
  logic [DueW-1:0] slot_left[Depth];
  logic [ID_W-1:0] slot_xid [Depth];
  logic [ID_W-1:0] dec_xid  [Depth];

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      slot_left[k] = u_lat.u_slot_fifo.entry_q[PtrW'(slot_write-1-k)][DueW-1:0] - u_lat.now_q;
      slot_xid[k]  = u_lat.u_slot_fifo.entry_q[PtrW'(slot_write-1-k)][DueW+:ID_W];
      dec_xid[k]   = u_lat.u_dec_fifo.entry_q[PtrW'(dec_read+k)][DecW-1-:ID_W];
    end
  end

  // Reference release, from the decision offered at the head of the queue
  // when the slot is due
  logic [       ID_W-1:0]              due_xid;
  logic                                own;
  logic                                clean;
  logic [     FLAG_W-1:0]              want_flags;
  logic [ DEC_WORD_W-1:0]              want_word;
  logic [      MON_W-1:0]              want_beat;
  logic [   NUM_TRIG-1:0]              want_candidate;
  logic [NUM_CLASSES-1:0][SCORE_W-1:0] want_score;
  logic [NUM_CLASSES-1:0][  OUT_W-1:0] want_out;
  logic [            5:0]              want_events;

  assign due_xid = xid_back(slot_expect - 8'd1);
  assign own     = !u_lat.dec_empty && u_lat.dec_head.xid == due_xid;
  assign clean   = own && u_lat.dec_head.flags == '0;

  always_comb begin
    want_flags = own ? u_lat.dec_head.flags : FLAG_W'(1 << FLAG_MISSING);

    want_word = '0;
    want_word[DEC_WORD_W-1-:XID_W] = XID_W'(due_xid);
    want_word[19:12] = want_flags;
    want_word[9] = own && u_lat.dec_head.bank;
    want_word[8] = clean ? u_lat.dec_head.accept : cfg_i.default_accept;
    want_word[7:0] = clean ? u_lat.dec_head.trig : cfg_i.default_trig;

    want_beat = '0;
    want_beat[XID_W-1:0] = XID_W'(due_xid);
    want_beat[12] = own && u_lat.dec_head.bank;
    want_beat[23:16] = want_flags;
    want_beat[47:32] = own ? u_lat.dec_head.gen : '0;

    want_candidate = clean ? u_lat.dec_head.candidate : '0;
    want_score = clean ? u_lat.dec_head.score : '0;
    want_out = clean ? u_lat.dec_head.out : '0;
    want_events = {
      want_flags[FLAG_LINK],
      own && u_lat.dec_head.sbe,
      want_flags[FLAG_MODEL],
      !own,
      want_flags[FLAG_XFORM],
      want_flags[FLAG_CASCADE]
    };
  end

  logic [ DEC_WORD_W-1:0]              want_word_q;
  logic [      MON_W-1:0]              want_beat_q;
  logic [   NUM_TRIG-1:0]              want_candidate_q;
  logic [NUM_CLASSES-1:0][SCORE_W-1:0] want_score_q;
  logic [NUM_CLASSES-1:0][  OUT_W-1:0] want_out_q;
  logic [            5:0]              want_events_q;

  always_ff @(posedge clk_i) begin
    if (u_lat.slot_pop) begin
      want_word_q      <= want_word;
      want_beat_q      <= want_beat;
      want_candidate_q <= want_candidate;
      want_score_q     <= want_score;
      want_out_q       <= want_out;
      want_events_q    <= want_events;
    end
  end

  // Cycles since the last release, up to 3
  logic [1:0] after_q;
  logic [1:0] after;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      after_q <= 2'd3;
    end else begin
      after_q <= (after == 2'd3) ? 2'd3 : after + 2'd1;
    end
  end

  assign after = dec_valid ? 2'd0 : after_q;

  // Properties
  logic [5:0] events;

  assign events = {
    csr.link_flagged,
    csr.model_sbe,
    csr.model_dbe,
    csr.missing,
    csr.xform_flagged,
    csr.cascade_error
  };

  always_comb begin
    if (running) begin
      // One release for every T0, at T0 + L, with its ID
      assert (dec_valid == (release_back >= 0));
      if (dec_valid) assert (dec_word[DEC_WORD_W-1-:XID_W] == XID_W'(xid_back(release_back)));

      // Neither queue overflows
      assert (!(u_lat.slot_push && u_lat.u_slot_fifo.full && !u_lat.slot_pop));
      if (faithful_q) assert (!(u_lat.dec_push && u_lat.u_dec_fifo.full && !u_lat.dec_pop));

      // With every decision in, each queued decision is its slot's, so none
      // with another ID waits behind the head, and each slot is released with
      // its own and without MISSING
      if (faithful_q) begin
        for (int k = 0; k < Depth; k++) begin
          if (8'(k) < dec_expect) assert (dec_xid[k] == xid_back(slot_expect - 8'd1 - 8'(k)));
        end
        if (u_lat.slot_pop) assert (u_lat.matched);
        assert (!csr.missing);
      end

      // Decision word, beats and events of the release
      if (dec_valid) begin
        assert (dec_word == want_word_q);
        assert (mon_sop && mon_valid && mon_data == want_beat_q);
        assert (releases.candidate == want_candidate_q);
        assert (releases.score == want_score_q && releases.out == want_out_q);
        assert (events == want_events_q);
      end else begin
        assert (!mon_sop && events == '0);
      end
      if (after == 2'd1) assert (mon_valid && mon_data == MON_W'(want_score_q));
      if (after == 2'd2) assert (mon_valid && mon_data == MON_W'(want_out_q));
      if (after == 2'd3) assert (!mon_valid);
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (running) begin
      cover (u_lat.slot_pop && clean && latency == LATENCY_MAX);
      cover (u_lat.slot_pop && own && !clean);
      cover (u_lat.slot_pop && !own && !u_lat.dec_empty);
      cover (u_lat.u_slot_fifo.full && latency == LATENCY_MAX);
      cover (faithful_q && u_lat.u_dec_fifo.full);
      cover (u_lat.stale);
    end
  end

  // Invariants for the induction. The waiting slots are the T0s younger than
  // L cycles and the queued decisions those older than the push point, and
  // both queues are read together. Slot k back from the newest is due
  // L - 1 - age(k) cycles from now.
  always_comb begin
    if (running) begin
      assert (since_q >= SinceW'(1) && since_q <= SinceW'(SLOT_LEN));
      assert (t0_count_q <= CountW'(CountTop));
      if (t0_count_q == '0) assert (since_q == SinceW'(SLOT_LEN));
      assert (slot_write - slot_read == (PtrW + 1)'(slot_expect));

      for (int k = 0; k < Depth; k++) begin
        if (8'(k) < slot_expect) begin
          assert (slot_left[k] == DueW'(latency - 8'd1 - age(k)));
          assert (slot_xid[k] == xid_back(8'(k)));
        end
      end

      assert (after_q != 2'd0);
      assert (u_lat.beat_left_q == ((after == 2'd0) ? 2'd2 : (after == 2'd1) ? 2'd1 : 2'd0));
      if (dec_valid) assert (u_lat.beat_rest_q[1] == want_out_q);
      if (after == 2'd1) assert (u_lat.beat_rest_q[0] == want_out_q);

      if (faithful_q) begin
        assert (dec_read == slot_read);
        assert (dec_write - dec_read == (PtrW + 1)'(dec_expect));
      end
    end
  end

endmodule
