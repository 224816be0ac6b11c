// Playback injector. It holds an image of frames per lane and, once armed at a
// crossing ID, plays one frame per slot into the receiver in place of the
// links. We decide each frame a few cycles ahead from the slot phase of the
// sequencer, read the images of all lanes in lockstep and rewrite the crossing
// ID and the CRC.
module ashl_mon_play
  import ashl_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            dp_rst_ni,
           ashl_reg_request_if.slave                        req,
           ashl_seq_if.mon                                  seq,
    input  logic                     [     RX_OFFSET_W-1:0] rx_offset_i,
    input  logic                     [NUM_LANES*LANE_W-1:0] link_data_i,
    input  logic                     [       NUM_LANES-1:0] link_valid_i,
    input  logic                     [       NUM_LANES-1:0] link_sof_i,
    output logic                     [NUM_LANES*LANE_W-1:0] link_data_o,
    output logic                     [       NUM_LANES-1:0] link_valid_o,
    output logic                     [       NUM_LANES-1:0] link_sof_o,
    output logic                                            done_o
);

  // Decision to word 0 delay
  localparam int unsigned LEAD = 4;

  localparam int unsigned ADDR_W = $clog2(PB_LANE_WORDS);
  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);
  localparam int unsigned FRAMES_W = 4;
  localparam int unsigned SKEW_W = 4;
  localparam int unsigned PB_COUNT_W = 16;
  localparam int unsigned DELAY_W = 7;
  localparam int unsigned LAG_MAX = (RX_OFFSET_MAX + SLOT_CYCLES - 1 - LEAD) / SLOT_CYCLES;
  localparam int unsigned LAG_W = $clog2(LAG_MAX + 1);
  localparam int unsigned XID_AHEAD_MAX = 2047;

  localparam logic [ADDR_W-1:0] LAST_IMAGE_WORD = ADDR_W'(PB_LANE_WORDS - 1);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(SLOT_CYCLES - 1);

  // PB_CTRL fields
  localparam int unsigned CTRL_START = 30;
  localparam int unsigned CTRL_STOP = 31;
  localparam int unsigned STAT_ARMED = 0;
  localparam int unsigned STAT_RUNNING = 1;

  // PB_CFG fields
  localparam int unsigned CFG_FRAMES_LSB = 0;
  localparam int unsigned CFG_SKEW_LSB = 4;
  localparam int unsigned CFG_KEEP = 8;
  localparam int unsigned CFG_COUNT_LSB = 16;

  // PB_ADDR fields
  localparam int unsigned ADDR_WORD_LSB = 0;
  localparam int unsigned ADDR_LANE_LSB = 12;

  // Configuration registers
  logic [FRAMES_W-1:0] cfg_frames_q;
  logic [SKEW_W-1:0] cfg_skew_q;
  logic cfg_keep_q;
  logic [PB_COUNT_W-1:0] cfg_count_q;
  logic [ADDR_W-1:0] addr_word_q;
  logic [LANE_IDX_W-1:0] addr_lane_q;
  logic [AXI_DATA_W-1:0] data_lo_q;

  // Run state
  logic armed_q;
  logic waiting_q;
  logic running_q;
  logic [XID_W-1:0] start_xid_q;
  logic stop_q;
  logic [XID_W-1:0] stop_last_xid_q;
  logic [PB_COUNT_W-1:0] remain_q;
  logic out_sel_q;

  // Answer registers
  logic ack_q;
  logic err_q;
  logic [AXI_DATA_W-1:0] rdata_q;

  logic busy;
  assign busy = armed_q || out_sel_q;

  // Slot phase from slot start
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] phase;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dp_rst_ni) begin
      phase_q <= '0;
    end else if (seq.slot_start) begin
      phase_q <= PHASE_W'(1);
    end else begin
      phase_q <= (phase_q == LAST_PHASE) ? '0 : phase_q + 1'b1;
    end
  end

  assign phase = seq.slot_start ? '0 : phase_q;

  // Request decode
  logic take;
  logic [XID_W-1:0] req_xid;
  logic [XID_W-1:0] xid_ahead;
  logic xid_ok;
  logic is_ctrl;
  logic is_cfg;
  logic is_addr;
  logic is_data_lo;
  logic is_data_hi;
  logic req_start;
  logic req_stop;
  logic start_ok;
  logic stop_ok;
  logic refuse;
  logic [AXI_DATA_W-1:0] read_data;

  // In the last phase we count the slot that starts with the marker, because the
  // sequencer slot ID changes one cycle after the marker cycle.
  logic [XID_W-1:0] current_xid;

  assign take = req.req && !ack_q;
  assign req_xid = req.wdata[XID_W-1:0];
  assign current_xid = seq.slot_xid + XID_W'(phase == LAST_PHASE);
  assign xid_ahead = req_xid - current_xid;
  assign xid_ok = seq.locked && xid_ahead >= XID_W'(SWAP_MIN_AHEAD)
                  && xid_ahead <= XID_W'(XID_AHEAD_MAX);

  assign is_ctrl = req.addr == REG_PB_CTRL;
  assign is_cfg = req.addr == REG_PB_CFG;
  assign is_addr = req.addr == REG_PB_ADDR;
  assign is_data_lo = req.addr == REG_PB_DATA_LO;
  assign is_data_hi = req.addr == REG_PB_DATA_HI;

  assign req_start = req.wdata[CTRL_START];
  assign req_stop = req.wdata[CTRL_STOP];
  assign start_ok = !req_stop && !busy && xid_ok;
  assign stop_ok = !req_start && out_sel_q && !stop_q && xid_ok;

  always_comb begin
    refuse = 1'b0;
    if (!(is_ctrl || is_cfg || is_addr || is_data_lo || is_data_hi)) begin
      refuse = 1'b1;
    end else if (req.we) begin
      if (is_ctrl) begin
        refuse = (req_start && !start_ok) || (req_stop && !stop_ok);
      end else if (is_data_hi) begin
        refuse = busy || addr_word_q > LAST_IMAGE_WORD;
      end else begin
        refuse = busy;
      end
    end
  end

  always_comb begin
    read_data = '0;
    if (is_ctrl) begin
      read_data[STAT_ARMED]   = armed_q;
      read_data[STAT_RUNNING] = out_sel_q;
    end else if (is_cfg) begin
      read_data[CFG_FRAMES_LSB+:FRAMES_W] = cfg_frames_q;
      read_data[CFG_SKEW_LSB+:SKEW_W] = cfg_skew_q;
      read_data[CFG_KEEP] = cfg_keep_q;
      read_data[CFG_COUNT_LSB+:PB_COUNT_W] = cfg_count_q;
    end else if (is_addr) begin
      read_data[ADDR_WORD_LSB+:ADDR_W] = addr_word_q;
      read_data[ADDR_LANE_LSB+:LANE_IDX_W] = addr_lane_q;
    end else if (is_data_lo) begin
      read_data = data_lo_q;
    end
  end

  logic write_ok;
  logic do_start;
  logic do_stop;
  logic do_load;

  assign write_ok = take && req.we && !refuse;
  assign do_start = write_ok && is_ctrl && req_start;
  assign do_stop  = write_ok && is_ctrl && req_stop;
  assign do_load  = write_ok && is_data_hi;

  // Page answer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= take;
      err_q   <= take && refuse;
      rdata_q <= (take && !req.we && !refuse) ? read_data : '0;
    end
  end

  assign req.ack   = ack_q;
  assign req.err   = err_q;
  assign req.rdata = rdata_q;

  // Registers kept over soft reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_frames_q <= '0;
      cfg_skew_q   <= '0;
      cfg_keep_q   <= 1'b0;
      cfg_count_q  <= '0;
      addr_word_q  <= '0;
      addr_lane_q  <= '0;
      data_lo_q    <= '0;
    end else if (write_ok) begin
      if (is_cfg) begin
        cfg_frames_q <= req.wdata[CFG_FRAMES_LSB+:FRAMES_W];
        cfg_skew_q   <= req.wdata[CFG_SKEW_LSB+:SKEW_W];
        cfg_keep_q   <= req.wdata[CFG_KEEP];
        cfg_count_q  <= req.wdata[CFG_COUNT_LSB+:PB_COUNT_W];
      end
      if (is_addr) begin
        addr_word_q <= req.wdata[ADDR_WORD_LSB+:ADDR_W];
        addr_lane_q <= req.wdata[ADDR_LANE_LSB+:LANE_IDX_W];
      end
      if (is_data_lo) begin
        data_lo_q <= req.wdata;
      end
      if (is_data_hi) begin
        addr_word_q <= (addr_word_q == LAST_IMAGE_WORD) ? '0 : addr_word_q + 1'b1;
      end
    end
  end

  // Image write
  // The write lands a cycle after its request. Nothing can observe that because
  // the image is write-only and playback stays off until a later request arms it.
  logic load_q;
  logic [LANE_IDX_W-1:0] load_lane_q;
  logic [ADDR_W-1:0] load_addr_q;
  logic [LANE_W-1:0] load_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
    end else begin
      load_q <= do_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_load) begin
      load_lane_q <= addr_lane_q;
      load_addr_q <= addr_word_q;
      load_data_q <= {req.wdata, data_lo_q};
    end
  end

  // Frame schedule
  // Word 0 of crossing x leaves at S + R - K - 1, where S is the slot start of
  // x (marker cycle + 1), so its decision falls D = R - K + 10 - LEAD cycles
  // after the slot start of x - 1. We split D into the phase and the number of
  // later slots with a compare chain.
  logic [DELAY_W-1:0] offset_effective;
  logic [DELAY_W-1:0] skew_effective;
  logic [DELAY_W-1:0] delay;
  logic [LAG_W-1:0] lag;
  logic [DELAY_W-1:0] lag_cycles;
  logic [PHASE_W-1:0] schedule_phase_q;
  logic [LAG_W-1:0] schedule_lag_q;
  logic [ADDR_W-1:0] last_addr_q;
  logic [FRAMES_W-1:0] frames_effective;

  assign offset_effective = (rx_offset_i < RX_OFFSET_W'(RX_OFFSET_MIN))
                    ? DELAY_W'(RX_OFFSET_MIN) : DELAY_W'(rx_offset_i);
  assign skew_effective = (cfg_skew_q > SKEW_W'(SLIP_MAX)) ? DELAY_W'(SLIP_MAX) : DELAY_W'(cfg_skew_q);
  assign delay = offset_effective - skew_effective + DELAY_W'(SLOT_CYCLES - 1 - LEAD);

  always_comb begin
    lag = '0;
    for (int unsigned i = 1; i <= LAG_MAX; i++) begin
      if (delay >= DELAY_W'(i * SLOT_CYCLES)) begin
        lag = LAG_W'(i);
      end
    end
  end

  always_comb begin
    lag_cycles = '0;
    for (int unsigned i = 1; i <= LAG_MAX; i++) begin
      if (lag == LAG_W'(i)) begin
        lag_cycles = DELAY_W'(i * SLOT_CYCLES);
      end
    end
  end

  assign frames_effective = (cfg_frames_q == '0) ? FRAMES_W'(1)
                    : (cfg_frames_q > FRAMES_W'(PB_FRAMES)) ? FRAMES_W'(PB_FRAMES) : cfg_frames_q;

  always_ff @(posedge clk_i) begin
    schedule_phase_q <= PHASE_W'(delay - lag_cycles);
    schedule_lag_q <= lag;
    last_addr_q <= ADDR_W'(frames_effective * FRAME_WORDS - 1);
  end

  // Frame decision, once per slot
  logic decide;
  logic [XID_W-1:0] decide_xid;
  logic first_frame;
  logic last_frame;
  logic frame_go;

  assign decide = seq.locked && phase == schedule_phase_q;
  assign decide_xid = seq.slot_xid + 1'b1 - XID_W'(schedule_lag_q);
  assign first_frame = waiting_q && decide_xid == start_xid_q;
  assign frame_go = decide && (first_frame || running_q);
  assign last_frame = (cfg_count_q != '0 && remain_q == PB_COUNT_W'(1))
                    || (stop_q && decide_xid == stop_last_xid_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dp_rst_ni) begin
      waiting_q <= 1'b0;
      running_q <= 1'b0;
      stop_q    <= 1'b0;
    end else begin
      if (do_start) begin
        waiting_q <= 1'b1;
        stop_q    <= 1'b0;
      end else if (frame_go) begin
        waiting_q <= 1'b0;
        running_q <= !last_frame;
      end
      if (do_stop) begin
        stop_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_start) begin
      start_xid_q <= req_xid;
      remain_q    <= cfg_count_q;
    end else if (frame_go) begin
      remain_q <= remain_q - 1'b1;
    end
    if (do_stop) begin
      stop_last_xid_q <= req_xid - 1'b1;
    end
  end

  // Image issue to all lanes
  logic issue_q;
  logic [WORD_IDX_W-1:0] issue_word_q;
  logic [ADDR_W-1:0] issue_addr_q;
  logic [XID_W-1:0] issue_xid_q;
  logic issue_first_q;
  logic issue_last_q;
  logic [ADDR_W-1:0] next_addr;

  assign next_addr = (issue_addr_q == last_addr_q) ? '0 : issue_addr_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dp_rst_ni) begin
      issue_q <= 1'b0;
      issue_word_q <= '0;
    end else if (frame_go) begin
      issue_q <= 1'b1;
      issue_word_q <= '0;
    end else if (issue_q) begin
      issue_q <= issue_word_q != LAST_WORD;
      issue_word_q <= issue_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_go) begin
      issue_addr_q  <= first_frame ? '0 : next_addr;
      issue_xid_q   <= decide_xid;
      issue_first_q <= first_frame;
      issue_last_q  <= last_frame;
    end else if (issue_q) begin
      issue_addr_q <= next_addr;
    end
  end

  // Read, then rewrite, then present
  logic read_q;
  logic [WORD_IDX_W-1:0] read_word_q;
  logic [XID_W-1:0] read_xid_q;
  logic read_first_q;
  logic read_last_q;
  logic rewrite_q;
  logic [WORD_IDX_W-1:0] rewrite_word_q;
  logic rewrite_first_q;
  logic rewrite_last_q;
  logic out_sof_q;
  logic done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dp_rst_ni) begin
      read_q    <= 1'b0;
      rewrite_q <= 1'b0;
      out_sel_q <= 1'b0;
      out_sof_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      read_q    <= issue_q;
      rewrite_q <= read_q;
      out_sel_q <= rewrite_q;
      out_sof_q <= rewrite_q && rewrite_word_q == '0;
      done_q    <= rewrite_q && rewrite_last_q && rewrite_word_q == LAST_WORD;
    end
  end

  always_ff @(posedge clk_i) begin
    read_word_q <= issue_word_q;
    read_xid_q <= issue_xid_q;
    read_first_q <= issue_first_q;
    read_last_q <= issue_last_q;
    rewrite_word_q <= read_word_q;
    rewrite_first_q <= read_first_q;
    rewrite_last_q <= read_last_q;
  end

  // Armed until first word 0
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dp_rst_ni) begin
      armed_q <= 1'b0;
    end else if (do_start) begin
      armed_q <= 1'b1;
    end else if (rewrite_q && rewrite_first_q && rewrite_word_q == '0) begin
      armed_q <= 1'b0;
    end
  end

  // Playback lanes
  logic [LANE_W-1:0] play_word[NUM_LANES];
  logic xid_write;
  logic crc_first;
  logic crc_write;

  assign xid_write = !cfg_keep_q && read_word_q == '0;
  assign crc_first = rewrite_word_q == '0;
  assign crc_write = !cfg_keep_q && rewrite_word_q == LAST_WORD;

  for (genvar n = 0; n < NUM_LANES; n++) begin : g_lane
    logic load_here;

    assign load_here = load_q && load_lane_q == LANE_IDX_W'(n);

    ashl_mon_play_lane u_lane (
        .clk_i      (clk_i),
        .ram_en_i   (issue_q || load_here),
        .ram_we_i   (load_here),
        .ram_addr_i (load_here ? load_addr_q : issue_addr_q),
        .ram_wdata_i(load_data_q),
        .xid_write_i(xid_write),
        .xid_i      (read_xid_q),
        .crc_first_i(crc_first),
        .crc_write_i(crc_write),
        .word_o     (play_word[n])
    );
  end

  // Receiver input
  // The select comes straight from a flop and is gated by both resets. The path
  // from the ports gains no cycle, and nothing is played or ended in reset.
  logic play_sel;

  assign play_sel = out_sel_q && rst_ni && dp_rst_ni;

  always_comb begin
    for (int unsigned n = 0; n < NUM_LANES; n++) begin
      link_data_o[n*LANE_W+:LANE_W] = play_sel ? play_word[n] : link_data_i[n*LANE_W+:LANE_W];
    end
  end

  assign link_valid_o = play_sel ? '1 : link_valid_i;
  assign link_sof_o = play_sel ? {NUM_LANES{out_sof_q}} : link_sof_i;
  assign done_o = done_q && rst_ni && dp_rst_ni;

endmodule
