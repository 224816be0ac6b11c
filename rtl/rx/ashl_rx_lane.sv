// One link lane of the receiver. Each word is registered, placed against the
// receive window, checked and written to the elastic buffer of the lane. Errors
// collect per crossing in two alternating sets, and the read-out judges and
// clears a set once the last word of the crossing has been read.
module ashl_rx_lane
  import ashl_pkg::*;
#(
    parameter int unsigned PTR_W = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [            LANE_W-1:0] link_data_i,
    input  logic                          link_valid_i,
    input  logic                          link_sof_i,
    input  logic                          window_run_i,
    input  logic [           PHASE_W-1:0] window_phase_i,
    input  logic [             XID_W-1:0] window_xid_i,
    input  logic [             PTR_W-1:0] window_base_i,
    input  logic                          judge_i,
    input  logic                          judge_half_i,
    input  logic                          enable_i,
    input  logic [                   7:0] lock_good_i,
    input  logic [                   7:0] lock_bad_i,
    output logic                          wr_en_o,
    output logic [             PTR_W-1:0] wr_base_o,
    output logic [        WORD_IDX_W-1:0] wr_word_o,
    output logic [         PAYLOAD_W-1:0] wr_payload_o,
    output logic [NUM_LANE_ERR_KINDS-1:0] error_o,
    output logic                          unlocked_o,
    output logic                          lock_lost_o,
    output logic                          locked_o
);

  localparam logic [PHASE_W-1:0] WINDOW_END = PHASE_W'(SLIP_MAX);
  localparam logic [PHASE_W-1:0] LATE_PHASE = PHASE_W'(SLIP_MAX + 1);
  localparam logic [PHASE_W-1:0] EARLY_PHASE = PHASE_W'(SLIP_MAX + 2);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);
  localparam int unsigned XID_LSB = PAYLOAD_W;
  localparam int unsigned CRC_LSB = LANE_W - CRC_W;

  typedef struct packed {
    logic started;
    logic timing;
    logic length;
    logic crc;
    logic xid;
  } lane_err_t;

  // Input register
  logic [LANE_W-1:0] data_q;
  logic valid_q;
  logic sof_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      sof_q   <= 1'b0;
    end else begin
      valid_q <= link_valid_i;
      sof_q   <= link_valid_i && link_sof_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= link_data_i;
  end

  // Window placement
  logic frame_start;
  logic in_window;
  logic is_late;
  logic is_early;
  logic window_half;

  assign frame_start = window_run_i && sof_q;
  assign in_window = window_phase_i <= WINDOW_END;
  assign is_late = window_phase_i == LATE_PHASE;
  assign is_early = window_phase_i == EARLY_PHASE;
  assign window_half = window_xid_i[0];

  // Frame tracking
  logic in_frame_q;
  logic own_window_q;
  logic own_half_q;
  logic [PTR_W-1:0] own_base_q;
  logic [WORD_IDX_W-1:0] word_q;
  logic short_q;
  logic [CRC_W-1:0] crc_q;
  logic frame_word;
  logic last_word;

  assign frame_word = !frame_start && in_frame_q;
  assign last_word  = frame_word && word_q == LAST_WORD;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      own_window_q <= 1'b0;
      own_half_q <= 1'b0;
      own_base_q <= '0;
      word_q <= '0;
      short_q <= 1'b0;
    end else if (frame_start) begin
      in_frame_q <= 1'b1;
      own_window_q <= in_window;
      own_half_q <= window_half;
      own_base_q <= window_base_i;
      word_q <= WORD_IDX_W'(1);
      short_q <= 1'b0;
    end else if (in_frame_q) begin
      in_frame_q <= !last_word;
      word_q <= word_q + 1'b1;
      if (!valid_q) begin
        short_q <= 1'b1;
      end
    end
  end

  // CRC with its field zeroed
  logic [CRC_W-1:0] crc_in;
  logic [LANE_W-1:0] crc_data;
  logic [CRC_W-1:0] crc_next;
  logic crc_bad;

  assign crc_in   = frame_start ? CRC_INIT : crc_q;
  assign crc_data = last_word ? {{CRC_W{1'b0}}, data_q[CRC_LSB-1:0]} : data_q;

  ashl_crc16_64 u_crc (
      .crc_i (crc_in),
      .data_i(crc_data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i) begin
    crc_q <= crc_next;
  end

  assign crc_bad = crc_next != data_q[LANE_W-1:CRC_LSB];

  // Error events per crossing
  lane_err_t event_err[2];

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      logic own_frame;
      logic window_sof;

      own_frame = in_frame_q && own_window_q && own_half_q == h[0];
      window_sof = frame_start && in_window && window_half == h[0];

      event_err[h].started = window_sof;
      event_err[h].xid = window_sof && data_q[XID_LSB+:XID_W] != window_xid_i;
      event_err[h].timing = frame_start && ((is_late && window_half == h[0])
                                         || (is_early && window_half != h[0]));
      event_err[h].length = own_frame && (frame_start || !valid_q);
      event_err[h].crc = own_frame && last_word && valid_q && !short_q && crc_bad;
    end
  end

  lane_err_t err_q[2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_q[0] <= '0;
      err_q[1] <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (judge_i && judge_half_i == h[0]) begin
          err_q[h] <= '0;
        end else begin
          err_q[h] <= err_q[h] | event_err[h];
        end
      end
    end
  end

  // Elastic buffer write
  assign wr_en_o = valid_q && (frame_start ? in_window : (in_frame_q && own_window_q));
  assign wr_base_o = frame_start ? window_base_i : own_base_q;
  assign wr_word_o = frame_start ? '0 : word_q;
  assign wr_payload_o = data_q[PAYLOAD_W-1:0];

  // Crossing judgement
  lane_err_t judged;
  logic [NUM_LANE_ERR_KINDS-1:0] kinds;

  assign judged = err_q[judge_half_i];

  always_comb begin
    kinds = '0;
    kinds[LANE_ERR_CRC] = judged.crc;
    kinds[LANE_ERR_LENGTH] = judged.length;
    kinds[LANE_ERR_TIMING] = !judged.started || judged.timing;
    kinds[LANE_ERR_XID] = judged.xid;
  end

  // Lane lock
  // We register the threshold compares. This is safe because the counts last moved
  // at least one slot before the judgement that uses them.
  logic locked_q;
  logic locked_next;
  logic good;
  logic [7:0] good_count_q;
  logic [7:0] bad_count_q;
  logic [7:0] good_limit;
  logic [7:0] bad_limit;
  logic good_enough_q;
  logic bad_enough_q;

  assign good = kinds == '0;
  assign good_limit = (lock_good_i == '0) ? '0 : lock_good_i - 1'b1;
  assign bad_limit = (lock_bad_i == '0) ? '0 : lock_bad_i - 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      good_enough_q <= 1'b0;
      bad_enough_q  <= 1'b0;
    end else begin
      good_enough_q <= good_count_q >= good_limit;
      bad_enough_q  <= bad_count_q >= bad_limit;
    end
  end

  always_comb begin
    if (!enable_i) begin
      locked_next = 1'b0;
    end else if (locked_q) begin
      locked_next = good || !bad_enough_q;
    end else begin
      locked_next = good && good_enough_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      good_count_q <= '0;
      bad_count_q <= '0;
    end else if (judge_i) begin
      locked_q <= locked_next;
      if (!enable_i || locked_next != locked_q) begin
        good_count_q <= '0;
        bad_count_q  <= '0;
      end else if (locked_q) begin
        good_count_q <= '0;
        bad_count_q  <= good ? '0 : bad_count_q + 1'b1;
      end else begin
        good_count_q <= good ? good_count_q + 1'b1 : '0;
        bad_count_q  <= '0;
      end
    end
  end

  assign error_o = (judge_i && enable_i) ? kinds : '0;
  assign unlocked_o = judge_i && enable_i && !locked_next;
  assign lock_lost_o = judge_i && enable_i && locked_q && !locked_next;
  assign locked_o = locked_q;

endmodule
