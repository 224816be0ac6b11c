// Output controller. Every T0 strobe queues the release cycle of its crossing,
// and every selector result is written to the frame buffer with its generation.
// In the release cycle we take the head result if it carries the expected
// crossing ID and send a default frame otherwise. The frame's 11 words leave on
// both lanes with a running CRC per lane.
module ashl_trk_out
  import ashl_trk_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  dp_rst_ni,
           ashl_seq_if.snk                                        seq,
           ashl_trk_csr_if.unit                                   csr,
           ashl_trk_items_if.unit                                 items,
           ashl_trk_track_if.snk                                  tracks,
           ashl_trk_release_if.src                                frames,
    output logic                   [NUM_OUT_LANES*OUT_LANE_W-1:0] trk_data_o,
    output logic                   [           NUM_OUT_LANES-1:0] trk_valid_o,
    output logic                   [           NUM_OUT_LANES-1:0] trk_sof_o
);

  import ashl_pkg::XID_W;
  import ashl_pkg::FLAG_W;
  import ashl_pkg::GEN_W;
  import ashl_pkg::CRC_W;
  import ashl_pkg::CRC_INIT;
  import ashl_pkg::FRAME_WORDS;
  import ashl_pkg::WORD_IDX_W;
  import ashl_pkg::SLOT_CYCLES;

  // The release decision is made two cycles ahead of T0 + L, one cycle for
  // the buffer read and one for the output register.
  localparam int unsigned ReadAhead = 2;
  localparam int unsigned SlotsWaiting = (L_MAX - ReadAhead + SLOT_CYCLES) / SLOT_CYCLES;
  localparam int unsigned SlotDepth = 2 ** $clog2(SlotsWaiting);
  localparam int unsigned CountW = $clog2(L_MAX + 1);
  localparam int unsigned FieldW = XID_W;
  localparam int unsigned LaneIdW = OUT_LANE_W - PAYLOAD_W - FieldW;
  localparam int unsigned BankPadW = FieldW - 1 - (GEN_W - XID_W);
  localparam logic [WORD_IDX_W-1:0] LastWord = WORD_IDX_W'(FRAME_WORDS - 1);
  localparam logic [FLAG_W-1:0] KeptFlags = FLAG_W'((1 << FLAG_LINK) | (1 << FLAG_LOCK)
      | (1 << FLAG_MARKER) | (1 << FLAG_ECC) | (1 << FLAG_TRUNC));

  typedef struct packed {
    logic [XID_W-1:0]  xid;
    logic [CountW-1:0] due;
  } release_slot_t;

  typedef struct packed {
    trk_ctx_t                 ctx;
    logic [TRACK_COUNT_W-1:0] count;
    logic [GEN_W-1:0]         gen;
  } head_t;

  // Cycle count
  logic [CountW-1:0] now_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Release slots
  release_slot_t slot_in;
  release_slot_t slot_head;
  logic slot_pop;
  logic slot_empty;

  assign slot_in.xid = seq.xid;
  assign slot_in.due = now_q + CountW'(csr.latency) - CountW'(ReadAhead);

  ashl_lat_fifo #(
      .DEPTH(SlotDepth),
      .WIDTH($bits(release_slot_t))
  ) u_slot_fifo (
      .clk_i  (clk_i),
      .rst_ni (dp_rst_ni),
      .push_i (seq.t0),
      .data_i (slot_in),
      .pop_i  (slot_pop),
      .head_o (slot_head),
      .empty_o(slot_empty)
  );

  assign slot_pop = !slot_empty && (slot_head.due == now_q);

  // Results into the buffer, with the generation and the scalar errors of the
  // crossing's bank
  head_t                   head_in;
  head_t                   buf_head;
  track_t [NUM_TRACKS-1:0] buf_track;
  logic                    buf_empty;
  logic                    buf_pop;
  logic                    buf_read;

  always_comb begin
    head_in.ctx = tracks.ctx;
    head_in.ctx.flags = tracks.ctx.flags & KeptFlags;
    head_in.ctx.flags[FLAG_ECC] = tracks.ctx.flags[FLAG_ECC] || items.err[tracks.ctx.bank].out_dbe;
    head_in.ctx.flags[FLAG_TRUNC] = tracks.ctx.flags[FLAG_TRUNC] || (tracks.ctx.trunc != '0);
    head_in.ctx.sbe = tracks.ctx.sbe || items.err[tracks.ctx.bank].out_sbe;
    head_in.count = tracks.count;
    head_in.gen = items.scalars[tracks.ctx.bank].generation;
  end

  ashl_trk_out_buf #(
      .DEPTH (OUT_BUF_DEPTH),
      .HEAD_W($bits(head_t))
  ) u_buf (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_ni),
      .push_i   (tracks.valid),
      .head_i   (head_in),
      .track_i  (tracks.track),
      .pop_i    (buf_pop),
      .read_i   (buf_read),
      .head_o   (buf_head),
      .empty_o  (buf_empty),
      .track_o  (buf_track)
  );

  // Release decision
  logic [XID_W-1:0] id_behind;
  logic             matched;
  logic             stale;
  logic             masked;

  assign id_behind = slot_head.xid - buf_head.ctx.xid;
  assign matched   = !slot_empty && !buf_empty && (id_behind == '0);
  assign masked    = (buf_head.ctx.flags & csr.error_mask) != '0;

  // A head result for an older crossing can never be released, so we drop it,
  // one per cycle and whether or not a slot is due.
  assign stale     = !slot_empty && !buf_empty && (id_behind != '0) && !id_behind[XID_W-1];
  assign buf_pop   = (slot_pop && matched) || stale;
  assign buf_read  = slot_pop && matched;

  // Frame fields, fixed in the decision cycle
  trk_ctx_t                     frame_ctx;
  logic     [TRACK_COUNT_W-1:0] frame_count;
  logic     [        GEN_W-1:0] frame_gen;
  logic                         sending_q;
  logic     [   WORD_IDX_W-1:0] word_q;
  trk_ctx_t                     frame_ctx_q;
  logic     [TRACK_COUNT_W-1:0] frame_count_q;
  logic     [        GEN_W-1:0] frame_gen_q;

  always_comb begin
    if (matched) begin
      frame_ctx   = buf_head.ctx;
      frame_count = masked ? '0 : buf_head.count;
      frame_gen   = buf_head.gen;
    end else begin
      frame_ctx       = '0;
      frame_ctx.xid   = slot_head.xid;
      frame_ctx.flags = FLAG_W'(1 << FLAG_DEFAULT);
      frame_count     = '0;
      frame_gen       = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      sending_q <= 1'b0;
      word_q    <= '0;
    end else if (slot_pop) begin
      sending_q <= 1'b1;
      word_q    <= '0;
    end else if (sending_q) begin
      if (word_q == LastWord) begin
        sending_q <= 1'b0;
      end else begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_pop) begin
      frame_ctx_q   <= frame_ctx;
      frame_count_q <= frame_count;
      frame_gen_q   <= frame_gen;
    end
  end

  // Frame words
  logic [      TRACK_W-1:0]                 track;
  logic [       FieldW-1:0]                 field;
  logic [NUM_OUT_LANES-1:0][OUT_LANE_W-1:0] word;
  logic [NUM_OUT_LANES-1:0][     CRC_W-1:0] crc_q;
  logic [NUM_OUT_LANES-1:0][     CRC_W-1:0] crc_next;

  // Slots past the track count go out as zero, which also empties a masked frame.
  assign track = (word_q < WORD_IDX_W'(frame_count_q)) ? buf_track[word_q] : '0;

  always_comb begin
    unique case (word_q)
      WORD_IDX_W'(0): field = frame_ctx_q.xid;
      WORD_IDX_W'(1): field = {frame_ctx_q.flags, frame_count_q};
      WORD_IDX_W'(2): field = frame_gen_q[XID_W-1:0];
      WORD_IDX_W'(3): field = {frame_ctx_q.bank, BankPadW'(0), frame_gen_q[GEN_W-1:XID_W]};
      default: field = '0;
    endcase
  end

  for (genvar j = 0; j < NUM_OUT_LANES; j++) begin : g_lane
    logic [ PAYLOAD_W-1:0] payload;
    logic [     CRC_W-1:0] crc_in;
    logic [OUT_LANE_W-1:0] crc_data;

    assign payload  = track[PAYLOAD_W*j+:PAYLOAD_W];
    assign crc_in   = (word_q == '0) ? CRC_INIT : crc_q[j];

    // The CRC field of the last word counts as zero
    assign crc_data = (word_q == LastWord) ? OUT_LANE_W'(payload) : {LaneIdW'(j), field, payload};

    ashl_crc16_64 u_crc (
        .crc_i (crc_in),
        .data_i(crc_data),
        .crc_o (crc_next[j])
    );

    assign word[j] = (word_q == LastWord) ? {crc_next[j], payload} : crc_data;
  end

  // Output registers
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      trk_valid_o  <= '0;
      trk_sof_o    <= '0;
      frames.valid <= 1'b0;
    end else begin
      trk_valid_o  <= {NUM_OUT_LANES{sending_q}};
      trk_sof_o    <= {NUM_OUT_LANES{sending_q && (word_q == '0)}};
      frames.valid <= sending_q && (word_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sending_q) begin
      trk_data_o <= word;
      crc_q      <= crc_next;
    end
    if (sending_q && (word_q == '0)) begin
      frames.ctx    <= frame_ctx_q;
      frames.tracks <= frame_count_q;
    end
  end

endmodule
