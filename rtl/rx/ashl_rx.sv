// Link receiver. The sequencer locks to the crossing marker and times a
// receive window and a read-out for every slot. Each lane checks its frames
// and writes their 48-bit payloads into its elastic buffer, and we read the 16
// buffers in lockstep, one beat per frame word.
module ashl_rx
  import ashl_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       dp_rst_ni,
    input logic                [NUM_LANES*LANE_W-1:0] link_data_i,
    input logic                [       NUM_LANES-1:0] link_valid_i,
    input logic                [       NUM_LANES-1:0] link_sof_i,
    input logic                                       marker_i,
    input logic                [           XID_W-1:0] marker_xid_i,
    input rx_cfg_t                                    cfg_i,
          ashl_rx_event_if.src                        events,
          ashl_bank_if.seq                            bank,
          ashl_seq_if.src                             seq,
          ashl_link_if.src                            beats
);

  localparam int unsigned PTR_W = 4;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  // Crossing sequencer
  logic locked;
  logic locked_event;
  logic slot_start;
  logic [XID_W-1:0] slot_xid;
  logic marker_error;
  logic window_run;
  logic [PHASE_W-1:0] window_phase;
  logic [XID_W-1:0] window_xid;
  logic [PTR_W-1:0] window_base;
  logic rd_active;
  logic [WORD_IDX_W-1:0] rd_word;
  logic [PTR_W-1:0] rd_base;
  logic [XID_W-1:0] rd_xid;
  logic rd_bank;
  logic [NUM_LANES-1:0] rd_enable;
  logic rd_marker;
  logic t0;
  logic [XID_W-1:0] t0_xid;

  ashl_rx_seq #(
      .PTR_W(PTR_W)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_ni),
      .marker_i      (marker_i),
      .marker_xid_i  (marker_xid_i),
      .rx_offset_i   (cfg_i.rx_offset),
      .lane_enable_i (cfg_i.lane_enable),
      .bank_tag_i    (bank.tag),
      .locked_o      (locked),
      .locked_event_o(locked_event),
      .slot_start_o  (slot_start),
      .slot_xid_o    (slot_xid),
      .marker_error_o(marker_error),
      .window_run_o  (window_run),
      .window_phase_o(window_phase),
      .window_xid_o  (window_xid),
      .window_base_o (window_base),
      .rd_active_o   (rd_active),
      .rd_word_o     (rd_word),
      .rd_base_o     (rd_base),
      .rd_xid_o      (rd_xid),
      .rd_bank_o     (rd_bank),
      .rd_enable_o   (rd_enable),
      .rd_marker_o   (rd_marker),
      .t0_o          (t0),
      .t0_xid_o      (t0_xid)
  );

  // Lanes and their elastic buffers
  logic judge;
  logic [NUM_LANES-1:0] lane_wr_en;
  logic [PTR_W-1:0] lane_wr_base[NUM_LANES];
  logic [WORD_IDX_W-1:0] lane_wr_word[NUM_LANES];
  payload_t lane_wr_obj[NUM_LANES];
  payload_t lane_rd_obj[NUM_LANES];
  logic [NUM_LANE_ERR_KINDS-1:0] lane_error[NUM_LANES];
  logic [NUM_LANES-1:0] lane_unlocked;
  logic [NUM_LANES-1:0] lane_lock_lost;
  logic [NUM_LANES-1:0] lane_locked;

  assign judge = rd_active && rd_word == LAST_WORD;

  for (genvar n = 0; n < NUM_LANES; n++) begin : g_lane
    ashl_rx_lane #(
        .PTR_W(PTR_W)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (dp_rst_ni),
        .link_data_i   (link_data_i[n*LANE_W+:LANE_W]),
        .link_valid_i  (link_valid_i[n]),
        .link_sof_i    (link_sof_i[n]),
        .window_run_i  (window_run),
        .window_phase_i(window_phase),
        .window_xid_i  (window_xid),
        .window_base_i (window_base),
        .judge_i       (judge),
        .judge_half_i  (rd_xid[0]),
        .enable_i      (rd_enable[n]),
        .lock_good_i   (cfg_i.lock_good),
        .lock_bad_i    (cfg_i.lock_bad),
        .wr_en_o       (lane_wr_en[n]),
        .wr_base_o     (lane_wr_base[n]),
        .wr_word_o     (lane_wr_word[n]),
        .wr_payload_o  (lane_wr_obj[n]),
        .error_o       (lane_error[n]),
        .unlocked_o    (lane_unlocked[n]),
        .lock_lost_o   (lane_lock_lost[n]),
        .locked_o      (lane_locked[n])
    );

    ashl_rx_ebuf #(
        .PTR_W(PTR_W)
    ) u_ebuf (
        .clk_i       (clk_i),
        .rst_ni      (dp_rst_ni),
        .wr_en_i     (lane_wr_en[n]),
        .wr_base_i   (lane_wr_base[n]),
        .wr_word_i   (lane_wr_word[n]),
        .wr_payload_i(lane_wr_obj[n]),
        .rd_en_i     (rd_active),
        .rd_base_i   (rd_base),
        .rd_word_i   (rd_word),
        .rd_payload_o(lane_rd_obj[n])
    );
  end

  // Crossing flags and lane events
  logic [FLAG_W-1:0] flags;
  logic [NUM_LANES-1:0] lane_kind[NUM_LANE_ERR_KINDS];

  always_comb begin
    flags = '0;
    flags[FLAG_MARKER] = rd_marker;
    flags[FLAG_LOCK] = |lane_unlocked;

    for (int unsigned n = 0; n < NUM_LANES; n++) begin
      flags[FLAG_LINK] = flags[FLAG_LINK] || lane_error[n] != '0;
      for (int unsigned k = 0; k < NUM_LANE_ERR_KINDS; k++) begin
        lane_kind[k][n] = lane_error[n][k];
      end
    end
  end

  // Output registers
  logic beat_valid_q;
  logic beat_sof_q;
  logic beat_eof_q;
  logic [WORD_IDX_W-1:0] beat_word_q;
  crossing_ctx_t beat_ctx_q;
  payload_t [NUM_LANES-1:0] beat_obj_q;
  logic [NUM_LANES-1:0] lane_kind_q[NUM_LANE_ERR_KINDS];
  logic lock_lost_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_sof_q   <= 1'b0;
      beat_eof_q   <= 1'b0;
      lock_lost_q  <= 1'b0;
      for (int unsigned k = 0; k < NUM_LANE_ERR_KINDS; k++) begin
        lane_kind_q[k] <= '0;
      end
    end else begin
      beat_valid_q <= rd_active;
      beat_sof_q   <= rd_active && rd_word == '0;
      beat_eof_q   <= judge;
      lock_lost_q  <= |lane_lock_lost;
      for (int unsigned k = 0; k < NUM_LANE_ERR_KINDS; k++) begin
        lane_kind_q[k] <= lane_kind[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beat_word_q <= rd_word;
    beat_ctx_q.xid <= rd_xid;
    beat_ctx_q.bank <= rd_bank;
    beat_ctx_q.flags <= judge ? flags : '0;
    beat_ctx_q.sbe <= 1'b0;
    for (int unsigned n = 0; n < NUM_LANES; n++) begin
      beat_obj_q[n] <= (rd_enable[n] && lane_rd_obj[n].valid) ? lane_rd_obj[n] : '0;
    end
  end

  // Beat port
  assign beats.valid = beat_valid_q;
  assign beats.sof = beat_sof_q;
  assign beats.eof = beat_eof_q;
  assign beats.word = beat_word_q;
  assign beats.ctx = beat_ctx_q;
  assign beats.payload = beat_obj_q;

  assign seq.t0 = t0;
  assign seq.xid = t0_xid;
  assign seq.locked = locked;
  assign seq.slot_start = slot_start;
  assign seq.slot_xid = slot_xid;

  assign bank.seq_locked = locked;
  assign bank.slot_start = slot_start;
  assign bank.slot_xid = slot_xid;

  assign events.lane_crc = lane_kind_q[LANE_ERR_CRC];
  assign events.lane_length = lane_kind_q[LANE_ERR_LENGTH];
  assign events.lane_timing = lane_kind_q[LANE_ERR_TIMING];
  assign events.lane_xid = lane_kind_q[LANE_ERR_XID];
  assign events.marker_error = marker_error;
  assign events.lock_lost = lock_lost_q;
  assign events.seq_locked_event = locked_event;
  assign events.seq_locked = locked;
  assign events.lane_locked = lane_locked;

endmodule
