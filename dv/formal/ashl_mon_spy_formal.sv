// Spy buffer with free register requests and releases, for the spy proof
module ashl_mon_spy_formal
  import ashl_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  dp_rst_ni,
    input logic                  req_i,
    input logic                  we_i,
    input logic [AXI_ADDR_W-1:0] addr_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic                  feat_valid_i,
    input logic                  feat_beat_i,
    input logic [     XID_W-1:0] feat_xid_i,
    input logic                  rel_valid_i,
    input logic [DEC_WORD_W-1:0] rel_word_i
);

  // Spy states
  localparam logic [1:0] Idle = 2'd0;
  localparam logic [1:0] Armed = 2'd1;
  localparam logic [1:0] Triggered = 2'd2;
  localparam logic [1:0] Frozen = 2'd3;

  ashl_reg_request_if req ();
  ashl_feat_if feat ();
  ashl_release_if releases ();

  logic frozen;

  assign req.req            = req_i;
  assign req.we             = we_i;
  assign req.addr           = addr_i;
  assign req.wdata          = wdata_i;
  assign feat.valid         = feat_valid_i;
  assign feat.beat          = feat_beat_i;
  assign feat.ctx           = '{xid: feat_xid_i, default: '0};
  assign feat.feature       = '0;
  assign releases.valid     = rel_valid_i;
  assign releases.word      = rel_word_i;
  assign releases.gen       = '0;
  assign releases.candidate = '0;
  assign releases.score     = '0;
  assign releases.out       = '0;

  ashl_mon_spy u_spy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .req      (req),
      .feat     (feat),
      .releases (releases),
      .frozen_o (frozen)
  );

  // Start in reset
  logic started_q = 1'b0;
  logic dp_run_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    dp_run_q  <= rst_ni && dp_rst_ni;
  end

  // Pipeline with two feature beats in consecutive cycles, the first only once
  // the crossing 16 slots earlier is released, and a release only after its beats.
  // The first cycle of a soft reset still carries what was due in it.
  logic [SPY_RECORDS-1:0] live_q;
  logic                   rel_seen_q;
  logic [            3:0] rel_last_q;
  logic                   beat_open_q;
  logic [      XID_W-1:0] beat_xid_q;
  logic [            3:0] feat_nibble;
  logic [            3:0] rel_nibble;

  assign feat_nibble = feat_xid_i[3:0];
  assign rel_nibble  = rel_word_i[DEC_WORD_W-XID_W+:4];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dp_rst_ni) begin
      live_q      <= '0;
      beat_open_q <= 1'b0;
      rel_seen_q  <= 1'b0;
    end else begin
      if (rel_valid_i) begin
        rel_seen_q <= 1'b1;
        rel_last_q <= rel_nibble;
      end
      beat_open_q <= feat_valid_i && !feat_beat_i;
      beat_xid_q  <= feat_xid_i;
      if (rel_valid_i) live_q[rel_nibble] <= 1'b0;
      if (feat_valid_i && feat_beat_i) live_q[feat_nibble] <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (!dp_rst_ni && !dp_run_q) assume (!feat_valid_i && !rel_valid_i);
    assume ((feat_valid_i && feat_beat_i) == beat_open_q);
    if (beat_open_q) assume (feat_xid_i == beat_xid_q);
    if (feat_valid_i && !feat_beat_i) begin
      assume (!live_q[feat_nibble] || (rel_valid_i && rel_nibble == feat_nibble));
    end
    if (rel_valid_i) assume (live_q[rel_nibble]);
    if (rel_valid_i && rel_seen_q) assume (rel_nibble == rel_last_q + 4'd1);
  end

  // Previous cycle
  logic                   frozen_q;
  logic                   freeze_q;
  logic                   ctrl_cmd_q;
  logic                   arm_q;
  logic [SPY_RECORDS-1:0] record_half_q;
  logic [      XID_W-1:0] newest_q;
  logic [            4:0] count_q;

  always_ff @(posedge clk_i) begin
    frozen_q      <= rst_ni && u_spy.state_q == Frozen;
    freeze_q      <= rst_ni && frozen;
    ctrl_cmd_q    <= u_spy.arm_cmd_q || u_spy.force_cmd_q || u_spy.stop_cmd_q;
    arm_q         <= u_spy.arm_cmd_q;
    record_half_q <= u_spy.record_half_q;
    newest_q      <= u_spy.newest_q;
    count_q       <= u_spy.count_q;
  end

  // Nibbles of the valid records, the newest and the count - 1 before it
  logic [SPY_RECORDS-1:0] in_record;

  always_comb begin
    for (int n = 0; n < SPY_RECORDS; n++) begin
      in_record[n] = 5'(u_spy.newest_q[3:0] - 4'(n)) < u_spy.count_q;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      // Nothing is written into the frozen record until an ARM discards it
      if (u_spy.state_q == Frozen && !u_spy.arm_cmd_q) begin
        assert (!u_spy.recording);
        if (feat_valid_i && in_record[feat_nibble]) begin
          assert (u_spy.feat_half != u_spy.record_half_q[feat_nibble]);
        end
      end

      // The release that ends a capture freezes it, even when a command or a
      // soft reset takes effect in the same cycle
      if (rel_valid_i && u_spy.state_q == Triggered && u_spy.remaining_q == 4'd1) assert (frozen);
      if (rel_valid_i && u_spy.state_q == Armed && u_spy.post_q == '0
          && (u_spy.trig_match || u_spy.force_q)) begin
        assert (frozen);
      end

      // It stays, with its position and count, until a control command, and a
      // soft reset never undoes a freeze
      if ((frozen_q || freeze_q) && !ctrl_cmd_q) assert (u_spy.state_q == Frozen);
      if (frozen_q && !arm_q && u_spy.state_q == Frozen) begin
        assert (u_spy.record_half_q == record_half_q && u_spy.newest_q == newest_q
            && u_spy.count_q == count_q);
      end
    end
  end

  // Invariants that make the proof inductive. A crossing whose features are
  // in, and newer than the recorded one of its nibble, sits in the other half.
  logic [SPY_RECORDS-1:0] newer;
  logic                   recording_state;

  assign recording_state = u_spy.state_q == Armed || u_spy.state_q == Triggered;

  always_comb begin
    for (int n = 0; n < SPY_RECORDS; n++) begin
      newer[n] = live_q[n] || (beat_open_q && beat_xid_q[3:0] == 4'(n));
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_spy.count_q <= 5'(SPY_RECORDS));
      if (u_spy.state_q == Idle) assert (u_spy.count_q == '0);
      if (beat_open_q) assert (u_spy.beat_half_q == u_spy.feat_half_q[beat_xid_q[3:0]]);
      if (beat_open_q) assert (!live_q[beat_xid_q[3:0]]);
      if (recording_state && u_spy.count_q != '0) begin
        assert (rel_seen_q && u_spy.newest_q[3:0] == rel_last_q);
      end
      for (int n = 0; n < SPY_RECORDS; n++) begin
        if (in_record[n] && (recording_state || u_spy.state_q == Frozen) && newer[n]) begin
          assert (u_spy.feat_half_q[n] != u_spy.record_half_q[n]);
        end
        if (in_record[n] && recording_state && !newer[n]) begin
          assert (u_spy.feat_half_q[n] == u_spy.record_half_q[n]);
        end
      end
    end
  end

endmodule
