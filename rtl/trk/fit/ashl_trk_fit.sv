// Track fitter. The 22 slots of a crossing arrive together and go to the two
// fitters a pair per cycle, slots 2b and 2b + 1 in beat b. The results leave
// in the same order 11 cycles later. The context collects the constant errors
// of all the crossing's fits by its last beat.
module ashl_trk_fit
  import ashl_trk_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                dp_rst_ni,
          ashl_trk_slot_if.snk slots,
          ashl_trk_load_if.fit load,
          ashl_trk_fit_if.src  fits
);

  localparam int unsigned ITEM_ADDR_W = ashl_pkg::ITEM_ADDR_W;
  localparam int unsigned BeatW = ashl_pkg::WORD_IDX_W;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(FIT_BEATS - 1);
  localparam int unsigned FitLatency = AT_FIT - AT_COMB - (FIT_BEATS - 1);
  localparam int unsigned Delay = FitLatency - 1;

  // Slot register
  // Beat 0 goes to the fitters in the strobe cycle, so only beats 1 to 10 are
  // held. The pairs shift down one place a beat and beat b is fed from place 1.
  slot_t    [FIT_BEATS-1:1][NUM_FITTERS-1:0] held_q;
  trk_ctx_t                                  ctx_q;
  logic                                      feeding_q;
  logic     [    BeatW-1:0]                  feed_beat_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      feeding_q   <= 1'b0;
      feed_beat_q <= BeatW'(1);
    end else if (slots.valid) begin
      feeding_q   <= 1'b1;
      feed_beat_q <= BeatW'(1);
    end else if (feeding_q) begin
      if (feed_beat_q == LastBeat) begin
        feeding_q <= 1'b0;
      end else begin
        feed_beat_q <= feed_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slots.valid) begin
      ctx_q <= slots.ctx;
      for (int b = 1; b < FIT_BEATS; b++) begin
        for (int r = 0; r < NUM_FITTERS; r++) begin
          held_q[b][r] <= slots.slot[NUM_FITTERS*b+r];
        end
      end
    end else if (feeding_q) begin
      for (int b = 1; b < FIT_BEATS - 1; b++) begin
        held_q[b] <= held_q[b+1];
      end
    end
  end

  // Feed
  logic                    feed_valid;
  logic  [      BeatW-1:0] feed_beat;
  logic                    feed_bank;
  slot_t [NUM_FITTERS-1:0] feed_slot;

  always_comb begin
    feed_valid = slots.valid || feeding_q;
    feed_beat  = slots.valid ? '0 : feed_beat_q;
    feed_bank  = slots.valid ? slots.ctx.bank : ctx_q.bank;
    for (int r = 0; r < NUM_FITTERS; r++) begin
      feed_slot[r] = slots.valid ? slots.slot[r] : held_q[1][r];
      feed_slot[r].valid = feed_valid && feed_slot[r].valid;
    end
  end

  // Load requests
  logic                    load_wr_q;
  logic                    load_rd_q;
  logic                    load_bank_q;
  logic [ ITEM_ADDR_W-1:0] load_addr_q;
  logic [ LOAD_DATA_W-1:0] load_wdata_q;
  logic [LOAD_CHECK_W-1:0] load_wcheck_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_wr_q <= 1'b0;
      load_rd_q <= 1'b0;
    end else begin
      load_wr_q <= load.request.wr_valid;
      load_rd_q <= load.request.rd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    load_bank_q   <= load.request.bank;
    load_addr_q   <= load.request.addr;
    load_wdata_q  <= load.request.wdata;
    load_wcheck_q <= load.request.wcheck;
  end

  // Fitters
  logic [NUM_FITTERS-1:0][ LOAD_DATA_W-1:0] unit_rdata;
  logic [NUM_FITTERS-1:0][LOAD_CHECK_W-1:0] unit_rcheck;
  logic [NUM_FITTERS-1:0]                   unit_sbe;
  logic [NUM_FITTERS-1:0]                   unit_dbe;
  fit_t [NUM_FITTERS-1:0]                   unit_fit;

  for (genvar r = 0; r < NUM_FITTERS; r++) begin : g_fitter
    ashl_trk_fit_unit #(
        .INDEX(r)
    ) u_unit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .dp_rst_ni    (dp_rst_ni),
        .slot_i       (feed_slot[r]),
        .bank_i       (feed_bank),
        .load_wr_i    (load_wr_q),
        .load_rd_i    (load_rd_q),
        .load_bank_i  (load_bank_q),
        .load_addr_i  (load_addr_q),
        .load_wdata_i (load_wdata_q),
        .load_wcheck_i(load_wcheck_q),
        .load_rdata_o (unit_rdata[r]),
        .load_rcheck_o(unit_rcheck[r]),
        .sbe_o        (unit_sbe[r]),
        .dbe_o        (unit_dbe[r]),
        .fit_o        (unit_fit[r])
    );
  end

  // Read-back, one fitter answers and the other gives zero
  logic [ LOAD_DATA_W-1:0] rdata_q;
  logic [LOAD_CHECK_W-1:0] rcheck_q;
  logic [ LOAD_DATA_W-1:0] rdata_out_q;
  logic [LOAD_CHECK_W-1:0] rcheck_out_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q      <= '0;
      rcheck_q     <= '0;
      rdata_out_q  <= '0;
      rcheck_out_q <= '0;
    end else begin
      rdata_q      <= unit_rdata[0] | unit_rdata[1];
      rcheck_q     <= unit_rcheck[0] | unit_rcheck[1];
      rdata_out_q  <= rdata_q;
      rcheck_out_q <= rcheck_q;
    end
  end

  assign load.rdata_fit  = rdata_out_q;
  assign load.rcheck_fit = rcheck_out_q;

  // Beat timing beside the fitters
  logic     [Delay-1:0]            beat_valid_q;
  logic     [Delay-1:0][BeatW-1:0] beat_q;
  logic                            out_valid;
  logic     [BeatW-1:0]            out_beat;
  trk_ctx_t                        out_ctx;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[Delay-2:0], feed_valid};
    end
    beat_q <= {beat_q[Delay-2:0], feed_beat};
  end

  assign out_valid = beat_valid_q[Delay-1];
  assign out_beat  = beat_q[Delay-1];

  // Output context
  // The crossing's own context is still held on beat 0, because the next
  // crossing's slots come at the earliest in that cycle.
  logic                 valid_q;
  logic                 sof_q;
  logic                 eof_q;
  logic     [BeatW-1:0] beat_out_q;
  trk_ctx_t             ctx_out_q;

  always_comb begin
    out_ctx = (out_beat == '0) ? ctx_q : ctx_out_q;
    out_ctx.sbe = out_ctx.sbe || (unit_sbe != '0);
    out_ctx.flags[FLAG_ECC] = out_ctx.flags[FLAG_ECC] || (unit_dbe != '0);
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      valid_q <= 1'b0;
      sof_q   <= 1'b0;
      eof_q   <= 1'b0;
    end else begin
      valid_q <= out_valid;
      sof_q   <= out_valid && (out_beat == '0);
      eof_q   <= out_valid && (out_beat == LastBeat);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      beat_out_q <= out_beat;
      ctx_out_q  <= out_ctx;
    end
  end

  assign fits.valid  = valid_q;
  assign fits.sof    = sof_q;
  assign fits.eof    = eof_q;
  assign fits.beat   = beat_out_q;
  assign fits.ctx    = ctx_out_q;
  assign fits.result = unit_fit;

endmodule
