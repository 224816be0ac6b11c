// Spy buffer. While armed or triggered we record each released crossing, and
// the buffer freezes after the trigger crossing and SPY_POST more. The features
// arrive long before the rest of their record, so their beats go into a ring of
// two halves per crossing-ID nibble, and the half toggles from one crossing of a
// nibble to the next. While frozen, the ring writes the half that the frozen
// record does not hold, which keeps the features of crossings in flight.
module ashl_mon_spy
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_reg_request_if.slave req,
    ashl_feat_if.mon feat,
    ashl_release_if.mon releases,
    output logic frozen_o
);

  localparam int unsigned RingAddrW = 6;
  localparam int unsigned CountW = $clog2(SPY_RECORDS + 1);
  localparam int unsigned PostW = $clog2(SPY_RECORDS);
  localparam int unsigned WordW = 6;
  localparam int unsigned RecordW = $clog2(SPY_RECORDS);
  localparam int unsigned NibbleW = $clog2(SPY_RECORDS);
  localparam logic [WordW-1:0] LastWord = WordW'(SPY_WORDS - 1);

  localparam int unsigned CtrlArm = 0;
  localparam int unsigned CtrlForce = 1;
  localparam int unsigned CtrlStop = 2;

  typedef enum logic [1:0] {
    SpyIdle      = 2'd0,
    SpyArmed     = 2'd1,
    SpyTriggered = 2'd2,
    SpyFrozen    = 2'd3
  } spy_state_e;

  spy_state_e                state_q;
  spy_state_e                state_d;

  logic       [NUM_TRIG-1:0] mask_q;
  logic                      on_error_q;
  logic                      on_match_q;
  logic       [   XID_W-1:0] match_xid_q;
  logic       [   PostW-1:0] post_q;
  logic       [   WordW-1:0] word_q;
  logic       [ RecordW-1:0] record_q;
  logic                      force_q;
  logic                      force_d;
  logic       [   PostW-1:0] remaining_q;
  logic       [   PostW-1:0] remaining_d;
  logic       [  CountW-1:0] count_q;
  logic       [  CountW-1:0] count_d;
  logic       [   XID_W-1:0] newest_q;
  logic       [   XID_W-1:0] newest_d;
  logic                      running_q;

  // Register writes
  logic                      ctrl_write;
  logic                      ctrl_refused;
  logic                      trig_write;
  logic                      post_write;
  logic                      addr_write;
  logic                      addr_refused;
  logic                      setup_locked;

  assign setup_locked = state_q == SpyArmed || state_q == SpyTriggered;
  assign ctrl_refused = (req.wdata[CtrlArm] && req.wdata[CtrlForce])
                        || (req.wdata[CtrlArm] && req.wdata[CtrlStop])
                        || (req.wdata[CtrlForce] && req.wdata[CtrlStop]);
  assign addr_refused = req.wdata[WordW-1:0] > LastWord;
  assign ctrl_write = req.req && req.we && req.addr == REG_SPY_CTRL && !ctrl_refused;
  assign trig_write = req.req && req.we && req.addr == REG_SPY_TRIG && !setup_locked;
  assign post_write = req.req && req.we && req.addr == REG_SPY_POST && !setup_locked;
  assign addr_write = req.req && req.we && req.addr == REG_SPY_ADDR && !addr_refused;

  // A SPY_CTRL command is held for a cycle and applied in the cycle after its
  // request, behind the release of that cycle. The capture it replaces can still
  // freeze on that release, and an ARM takes the release as its first record.
  logic                    arm_cmd_q;
  logic                    force_cmd_q;
  logic                    stop_cmd_q;

  // Released crossing
  logic       [ XID_W-1:0] rel_xid;
  logic       [FLAG_W-1:0] rel_flags;
  logic                    trig_match;
  logic                    forced;
  logic                    hit;
  logic                    discard_freeze;
  spy_state_e              capture_state;
  logic                    recording;

  assign rel_xid = releases.word[DEC_WORD_W-1-:XID_W];
  assign rel_flags = releases.word[12+:FLAG_W];
  assign trig_match = (releases.word[NUM_TRIG-1:0] & mask_q) != '0 || (on_error_q && rel_flags != '0)
                      || (on_match_q && rel_xid == match_xid_q);
  assign forced = force_q || (force_cmd_q && state_q == SpyArmed);
  assign capture_state = arm_cmd_q ? SpyArmed : state_q;
  assign recording = releases.valid && (capture_state == SpyArmed || capture_state == SpyTriggered);
  assign hit = trig_match || (forced && !arm_cmd_q);

  // Freeze discarded by ARM
  assign discard_freeze = arm_cmd_q && releases.valid
                          && ((state_q == SpyArmed && (trig_match || force_q) && post_q == '0)
                              || (state_q == SpyTriggered && remaining_q == PostW'(1)));

  // A soft reset stops a recording at its first cycle, after the release of that
  // cycle. A buffer armed while the datapath is held in reset stays armed.
  logic soft_reset_start;

  assign soft_reset_start = running_q && !dp_rst_ni;

  // Capture state
  always_comb begin
    state_d     = state_q;
    force_d     = force_q;
    remaining_d = remaining_q;
    count_d     = count_q;
    newest_d    = newest_q;
    frozen_o    = discard_freeze;

    if (arm_cmd_q) begin
      state_d  = SpyArmed;
      count_d  = '0;
      newest_d = '0;
      force_d  = 1'b0;
    end else if (force_cmd_q && state_q == SpyArmed) begin
      force_d = 1'b1;
    end

    if (recording) begin
      count_d  = (count_d == CountW'(SPY_RECORDS)) ? count_d : count_d + 1'b1;
      newest_d = rel_xid;
      if (capture_state == SpyArmed && hit) begin
        if (post_q == '0) begin
          state_d  = SpyFrozen;
          frozen_o = 1'b1;
        end else begin
          state_d     = SpyTriggered;
          remaining_d = post_q;
        end
      end else if (capture_state == SpyTriggered) begin
        if (remaining_q == PostW'(1)) begin
          state_d  = SpyFrozen;
          frozen_o = 1'b1;
        end else begin
          remaining_d = remaining_q - 1'b1;
        end
      end
    end

    if (stop_cmd_q) begin
      state_d = SpyIdle;
    end

    if (soft_reset_start && (state_d == SpyArmed || state_d == SpyTriggered)) begin
      state_d = SpyIdle;
    end

    // Idle holds no valid record
    if (state_d == SpyIdle) begin
      count_d  = '0;
      newest_d = '0;
    end

    if (state_d != SpyArmed) begin
      force_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= SpyIdle;
      force_q     <= 1'b0;
      remaining_q <= '0;
      count_q     <= '0;
      newest_q    <= '0;
      running_q   <= 1'b0;
      arm_cmd_q   <= 1'b0;
      force_cmd_q <= 1'b0;
      stop_cmd_q  <= 1'b0;
      mask_q      <= '0;
      on_error_q  <= 1'b0;
      on_match_q  <= 1'b0;
      match_xid_q <= '0;
      post_q      <= '0;
    end else begin
      state_q     <= state_d;
      force_q     <= force_d;
      remaining_q <= remaining_d;
      count_q     <= count_d;
      newest_q    <= newest_d;
      running_q   <= dp_rst_ni;
      arm_cmd_q   <= ctrl_write && req.wdata[CtrlArm];
      force_cmd_q <= ctrl_write && req.wdata[CtrlForce];
      stop_cmd_q  <= ctrl_write && req.wdata[CtrlStop];
      if (trig_write) begin
        mask_q      <= req.wdata[NUM_TRIG-1:0];
        on_error_q  <= req.wdata[8];
        on_match_q  <= req.wdata[9];
        match_xid_q <= req.wdata[16+:XID_W];
      end
      if (post_write) begin
        post_q <= req.wdata[PostW-1:0];
      end
    end
  end

  // Feature ring halves
  // Records are kept by crossing-ID nibble too, which works because recorded
  // crossings are consecutive slots.
  logic [SPY_RECORDS-1:0] feat_half_q;
  logic [SPY_RECORDS-1:0] record_half_q;
  logic [    NibbleW-1:0] feat_nibble;
  logic                   feat_half;
  logic                   beat_half_q;
  logic [  RingAddrW-1:0] feat_waddr;

  assign feat_nibble = feat.ctx.xid[NibbleW-1:0];

  always_comb begin
    if (feat.beat) begin
      feat_half = beat_half_q;
    end else if (state_q == SpyFrozen && !arm_cmd_q) begin
      feat_half = !record_half_q[feat_nibble];
    end else begin
      feat_half = !feat_half_q[feat_nibble];
    end
  end

  assign feat_waddr = {feat_half, feat_nibble, feat.beat};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      feat_half_q   <= '0;
      record_half_q <= '0;
      beat_half_q   <= 1'b0;
    end else begin
      if (feat.valid && !feat.beat) begin
        feat_half_q[feat_nibble] <= feat_half;
        beat_half_q              <= feat_half;
      end
      if (recording) begin
        record_half_q[rel_xid[NibbleW-1:0]] <= feat_half_q[rel_xid[NibbleW-1:0]];
      end
    end
  end

  // Indirect read window
  // A read waits out the cycles of a feature write, at most the two beats of
  // one crossing.
  logic               data_read;
  logic               data_ok;
  logic               read_pending_q;
  logic               read_issue;
  logic [NibbleW-1:0] read_nibble;
  logic               read_valid;
  logic               read_valid_q;
  logic               read_last_q;
  logic               answer_q;

  assign data_read = req.req && !req.we && req.addr == REG_SPY_DATA;
  assign data_ok = state_q == SpyFrozen;
  assign read_issue = ((data_read && data_ok) || read_pending_q) && !feat.valid;
  assign read_nibble = newest_q[NibbleW-1:0] + NibbleW'(record_q) + 1'b1;
  assign read_valid = {1'b0, record_q} + count_q >= (CountW + 1)'(SPY_RECORDS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      answer_q       <= 1'b0;
      read_valid_q   <= 1'b0;
      read_last_q    <= 1'b0;
      word_q         <= '0;
      record_q       <= '0;
    end else begin
      read_pending_q <= ((data_read && data_ok) || read_pending_q) && !read_issue;
      answer_q       <= read_issue;
      if (read_issue) begin
        read_valid_q <= read_valid;
        read_last_q  <= word_q == LastWord;
      end
      if (addr_write) begin
        word_q   <= req.wdata[WordW-1:0];
        record_q <= req.wdata[8+:RecordW];
      end else if (read_issue) begin
        if (word_q == LastWord) begin
          word_q   <= '0;
          record_q <= record_q + 1'b1;
        end else begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  logic [AXI_DATA_W-1:0] ram_rdata;

  ashl_mon_spy_ram u_ram (
      .clk_i       (clk_i),
      .feat_we_i   (feat.valid),
      .feat_waddr_i(feat_waddr),
      .feat_wdata_i(feat.feature),
      .tail_we_i   (recording),
      .tail_waddr_i(rel_xid[NibbleW-1:0]),
      .tail_wdata_i({releases.gen, releases.word, releases.out, releases.score}),
      .read_i      (read_issue),
      .read_ring_i ({record_half_q[read_nibble], read_nibble, word_q[4]}),
      .read_tail_i (read_nibble),
      .read_word_i (word_q),
      .rdata_o     (ram_rdata)
  );

  // Register page
  logic                  known;
  logic                  refused;
  logic [AXI_DATA_W-1:0] read_data;

  always_comb begin
    known     = 1'b1;
    refused   = 1'b0;
    read_data = '0;

    unique case (req.addr)
      REG_SPY_CTRL: begin
        read_data[1:0] = state_q;
        refused = req.we && ctrl_refused;
      end
      REG_SPY_TRIG: begin
        read_data[NUM_TRIG-1:0] = mask_q;
        read_data[8] = on_error_q;
        read_data[9] = on_match_q;
        read_data[16+:XID_W] = match_xid_q;
        refused = req.we && setup_locked;
      end
      REG_SPY_POST: begin
        read_data[PostW-1:0] = post_q;
        refused = req.we && setup_locked;
      end
      REG_SPY_STATUS: begin
        read_data[XID_W-1:0]  = newest_q;
        read_data[16+:CountW] = count_q;
      end
      REG_SPY_ADDR: begin
        read_data[WordW-1:0] = word_q;
        read_data[8+:RecordW] = record_q;
        refused = req.we && addr_refused;
      end
      REG_SPY_DATA: refused = !req.we && !data_ok;
      default: known = 1'b0;
    endcase
  end

  // Page answers
  // Register reads and all writes are answered a cycle after the request, and
  // data reads a cycle after their RAM read.
  logic                  reg_answer_q;
  logic                  reg_err_q;
  logic [AXI_DATA_W-1:0] reg_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_answer_q <= 1'b0;
      reg_err_q    <= 1'b0;
    end else begin
      reg_answer_q <= req.req && !(data_read && data_ok);
      reg_err_q    <= req.req && (!known || refused);
    end
  end

  always_ff @(posedge clk_i) begin
    reg_rdata_q <= read_data;
  end

  always_comb begin
    req.ack   = (reg_answer_q && !reg_err_q) || answer_q;
    req.err   = reg_answer_q && reg_err_q;
    req.rdata = reg_rdata_q;

    if (answer_q) begin
      req.rdata = read_valid_q ? ram_rdata : '0;
      if (read_last_q) req.rdata[AXI_DATA_W-1] = read_valid_q;
    end
  end

endmodule
