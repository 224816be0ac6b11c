// Latency controller. Every T0 strobe from the sequencer is queued with its
// release cycle, and every decision from the pipeline is queued beside it.
// When a release cycle comes, we send the head decision if it carries the
// expected crossing ID and no flag, and the default decision otherwise.
module ashl_lat
  import ashl_pkg::*;
#(
    parameter int unsigned SLOT_LEN    = SLOT_CYCLES,
    parameter int unsigned LATENCY_MAX = L_MAX,
    parameter int unsigned ID_W        = XID_W
) (
    input logic clk_i,
    input logic dp_rst_ni,
    ashl_csr_if.lat csr,
    ashl_seq_if.snk seq,
    ashl_dec_if.snk dec,
    output logic dec_valid_o,
    output logic [DEC_WORD_W-1:0] dec_word_o,
    output logic mon_valid_o,
    output logic mon_sop_o,
    output logic [MON_W-1:0] mon_data_o,
    ashl_release_if.src releases
);

  // A slot waits from T0 to T0 + L - 1, which at L = 176 and one T0 every 11 cycles
  // means at most 16 slots. The decision queue needs no more entries, because a
  // queued decision always has its slot waiting.
  localparam int unsigned SlotsWaiting = (LATENCY_MAX + SLOT_LEN - 2) / SLOT_LEN;
  localparam int unsigned SlotDepth = 2 ** $clog2(SlotsWaiting);
  localparam int unsigned DecDepth = SlotDepth;
  localparam int unsigned CountW = $clog2(LATENCY_MAX + 1);

  typedef struct packed {
    logic [ID_W-1:0]   xid;
    logic [CountW-1:0] due;
  } slot_t;

  typedef struct packed {
    logic [ID_W-1:0]                     xid;
    logic                                bank;
    logic [FLAG_W-1:0]                   flags;
    logic                                sbe;
    logic [GEN_W-1:0]                    gen;
    logic [NUM_TRIG-1:0]                 trig;
    logic                                accept;
    logic [NUM_TRIG-1:0]                 candidate;
    logic [NUM_CLASSES-1:0][SCORE_W-1:0] score;
    logic [NUM_CLASSES-1:0][OUT_W-1:0]   out;
  } decision_t;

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
  slot_t slot_in;
  slot_t slot_head;
  logic  slot_push;
  logic  slot_pop;
  logic  slot_empty;

  // A slot is due one cycle ahead of T0 + L because the result is registered
  // once more before the port.
  assign slot_in.xid = seq.xid[ID_W-1:0];
  assign slot_in.due = now_q + CountW'(csr.cfg.latency) - CountW'(1);
  assign slot_push   = seq.t0;

  ashl_lat_fifo #(
      .DEPTH(SlotDepth),
      .WIDTH($bits(slot_t))
  ) u_slot_fifo (
      .clk_i  (clk_i),
      .rst_ni (dp_rst_ni),
      .push_i (slot_push),
      .data_i (slot_in),
      .pop_i  (slot_pop),
      .head_o (slot_head),
      .empty_o(slot_empty)
  );

  assign slot_pop = !slot_empty && (slot_head.due == now_q);

  // Decisions from the pipeline
  decision_t dec_in;
  decision_t dec_head;
  logic      dec_push;
  logic      dec_pop;
  logic      dec_empty;

  assign dec_in.xid = dec.ctx.xid[ID_W-1:0];
  assign dec_in.bank = dec.ctx.bank;
  assign dec_in.flags = dec.ctx.flags;
  assign dec_in.sbe = dec.ctx.sbe;
  assign dec_in.gen = dec.gen;
  assign dec_in.trig = dec.trig;
  assign dec_in.accept = dec.accept;
  assign dec_in.candidate = dec.candidate;
  assign dec_in.score = dec.score;
  assign dec_in.out = dec.out;
  assign dec_push = dec.valid;

  ashl_lat_fifo #(
      .DEPTH(DecDepth),
      .WIDTH($bits(decision_t))
  ) u_dec_fifo (
      .clk_i  (clk_i),
      .rst_ni (dp_rst_ni),
      .push_i (dec_push),
      .data_i (dec_in),
      .pop_i  (dec_pop),
      .head_o (dec_head),
      .empty_o(dec_empty)
  );

  // Head match
  logic [ID_W-1:0] id_behind;
  logic            matched;
  logic            stale;

  assign id_behind = slot_head.xid - dec_head.xid;
  assign matched   = !slot_empty && !dec_empty && (id_behind == '0);

  // We drop a head decision for an older crossing, one per cycle and whether or
  // not a slot is due, because it cannot match.
  assign stale     = !slot_empty && !dec_empty && (id_behind != '0) && !id_behind[ID_W-1];
  assign dec_pop   = (slot_pop && matched) || stale;

  // Decision word and monitoring beats
  logic                                flagged;
  logic [     FLAG_W-1:0]              flags;
  logic                                bank;
  logic [      GEN_W-1:0]              gen;
  logic [   NUM_TRIG-1:0]              trig;
  logic                                accept;
  logic [   NUM_TRIG-1:0]              candidate;
  logic [NUM_CLASSES-1:0][SCORE_W-1:0] score;
  logic [NUM_CLASSES-1:0][  OUT_W-1:0] out;
  logic [ DEC_WORD_W-1:0]              word;
  logic [      MON_W-1:0]              beat_head;

  assign flagged = dec_head.flags != '0;

  always_comb begin
    flags  = dec_head.flags;
    bank   = dec_head.bank;
    gen    = dec_head.gen;
    trig   = dec_head.trig;
    accept = dec_head.accept;
    candidate = dec_head.candidate;
    score  = dec_head.score;
    out    = dec_head.out;

    if (!matched) begin
      flags = FLAG_W'(1 << FLAG_MISSING);
      bank  = 1'b0;
      gen   = '0;
    end
    if (!matched || flagged) begin
      trig   = csr.cfg.default_trig;
      accept = csr.cfg.default_accept;
      candidate = '0;
      score  = '0;
      out    = '0;
    end
  end

  assign word = {XID_W'(slot_head.xid), flags, 2'b00, bank, accept, trig};
  assign beat_head = {16'h0000, gen, 8'h00, flags, 3'b000, bank, XID_W'(slot_head.xid)};

  // Output registers
  logic [         1:0][MON_W-1:0] beat_rest_q;
  logic [         1:0]            beat_left_q;
  logic [NUM_TRIG-1:0]            rel_candidate_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      dec_valid_o       <= 1'b0;
      mon_valid_o       <= 1'b0;
      mon_sop_o         <= 1'b0;
      beat_left_q       <= '0;
      csr.link_flagged  <= 1'b0;
      csr.model_sbe     <= 1'b0;
      csr.model_dbe     <= 1'b0;
      csr.missing       <= 1'b0;
      csr.xform_flagged <= 1'b0;
      csr.cascade_error <= 1'b0;
    end else begin
      dec_valid_o       <= slot_pop;
      mon_sop_o         <= slot_pop;
      csr.link_flagged  <= slot_pop && flags[FLAG_LINK];
      csr.model_sbe     <= slot_pop && matched && dec_head.sbe;
      csr.model_dbe     <= slot_pop && flags[FLAG_MODEL];
      csr.missing       <= slot_pop && !matched;
      csr.xform_flagged <= slot_pop && flags[FLAG_XFORM];
      csr.cascade_error <= slot_pop && flags[FLAG_CASCADE];
      if (slot_pop) begin
        mon_valid_o <= 1'b1;
        beat_left_q <= 2'd2;
      end else begin
        mon_valid_o <= beat_left_q != '0;
        beat_left_q <= (beat_left_q != '0) ? beat_left_q - 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_pop) begin
      rel_candidate_q <= candidate;
      dec_word_o      <= word;
      mon_data_o      <= beat_head;
      beat_rest_q[0]  <= score;
      beat_rest_q[1]  <= out;
    end else begin
      mon_data_o     <= beat_rest_q[0];
      beat_rest_q[0] <= beat_rest_q[1];
      beat_rest_q[1] <= '0;
    end
  end

  // Released crossing for the monitor
  assign releases.valid     = dec_valid_o;
  assign releases.word      = dec_word_o;
  assign releases.gen       = mon_data_o[32+:GEN_W];
  assign releases.candidate = rel_candidate_q;
  assign releases.score     = beat_rest_q[0];
  assign releases.out       = beat_rest_q[1];

endmodule
