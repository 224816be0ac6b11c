// Decision unit. Each trigger bit compares a class output or raw score with
// its threshold, then applies its veto mask and fractional prescaler in the
// next stage, where the vetoes are sampled. A commit strobe copies the staged
// menu to the active one at the next crossing and clears the accumulators.
module ashl_dec
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic [NUM_VETO-1:0] veto_i,
    ashl_csr_if.dec csr,
    ashl_xform_out_if.snk xform_out,
    ashl_dec_if.src dec
);

  localparam int unsigned AccW = PRESCALE_W + 1;
  localparam int unsigned StepW = AccW + 1;
  localparam logic [PRESCALE_W-1:0] PrescaleOne = PRESCALE_W'(PRESCALE_ONE);

  // Menu commit
  trig_cfg_t [NUM_TRIG-1:0] active_menu;
  trig_cfg_t [NUM_TRIG-1:0] menu;
  logic                     menu_pending_q;
  logic      [   XID_W-1:0] first_xid_q;
  logic                     commit;

  // A strobe in the cycle of a crossing waits for the next crossing, and a
  // strobe while one is pending is ignored.
  assign commit = menu_pending_q && xform_out.valid && dp_rst_ni;
  assign menu   = commit ? csr.menu : active_menu;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_menu    <= '0;
      menu_pending_q <= 1'b0;
      first_xid_q    <= '0;
    end else begin
      if (commit) begin
        active_menu <= csr.menu;
        first_xid_q <= xform_out.ctx.xid;
      end
      if (menu_pending_q) begin
        menu_pending_q <= !commit;
      end else begin
        menu_pending_q <= csr.menu_commit;
      end
    end
  end

  assign csr.menu_pending   = menu_pending_q;
  assign csr.menu_first_xid = first_xid_q;

  // Stage 1, threshold compare
  logic [NUM_TRIG-1:0]            candidate;
  logic [NUM_TRIG-1:0][StepW-1:0] step_down;

  for (genvar b = 0; b < NUM_TRIG; b++) begin : g_compare
    logic [SCORE_W-1:0] raw;
    logic [OUT_W-1:0] out;
    logic [PRESCALE_W-1:0] factor;

    assign raw = xform_out.score[menu[b].class_sel];
    assign out = xform_out.out[menu[b].class_sel];
    assign factor = (menu[b].prescale < PrescaleOne) ? PrescaleOne : menu[b].prescale;

    always_comb begin
      if (menu[b].source) begin
        candidate[b] = menu[b].enable && ($signed(raw) >= $signed(menu[b].thresh));
      end else begin
        candidate[b] = menu[b].enable && (out >= menu[b].thresh);
      end
    end

    // Precompute 256 - factor here to leave stage 2 a single add.
    assign step_down[b] = StepW'(PRESCALE_ONE) - StepW'(factor);
  end

  logic                                          s1_valid;
  crossing_ctx_t                                 s1_ctx;
  logic          [      GEN_W-1:0]               s1_gen;
  logic          [NUM_CLASSES-1:0][ SCORE_W-1:0] s1_score;
  logic          [NUM_CLASSES-1:0][   OUT_W-1:0] s1_out;
  logic          [   NUM_TRIG-1:0]               s1_candidate;
  logic          [   NUM_TRIG-1:0][NUM_VETO-1:0] s1_veto_mask;
  logic          [   NUM_TRIG-1:0][   StepW-1:0] s1_step_down;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= xform_out.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_ctx       <= xform_out.ctx;
    s1_gen       <= xform_out.gen;
    s1_score     <= xform_out.score;
    s1_out       <= xform_out.out;
    s1_candidate <= candidate;
    s1_step_down <= step_down;
    for (int unsigned b = 0; b < NUM_TRIG; b++) begin
      s1_veto_mask[b] <= menu[b].veto_mask;
    end
  end

  // Stage 2, veto and prescale
  logic                          s1_clean;
  logic [NUM_TRIG-1:0]           passed;
  logic [NUM_TRIG-1:0]           fire;
  logic [NUM_TRIG-1:0][AccW-1:0] acc_q;
  logic [NUM_TRIG-1:0][AccW-1:0] acc_next;

  assign s1_clean = s1_valid && (s1_ctx.flags == '0);

  for (genvar b = 0; b < NUM_TRIG; b++) begin : g_prescale
    logic [ AccW-1:0] raised;
    logic [StepW-1:0] lowered;

    assign passed[b] = s1_candidate[b] && ((s1_veto_mask[b] & veto_i) == '0);
    assign raised = acc_q[b] + AccW'(PRESCALE_ONE);
    assign lowered = StepW'(acc_q[b]) + s1_step_down[b];
    assign fire[b] = !lowered[StepW-1];
    assign acc_next[b] = fire[b] ? lowered[AccW-1:0] : raised;
  end

  // Flagged crossings leave the accumulators alone, and a commit clears them
  // even when the previous crossing updates them in the same cycle.
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      acc_q <= '0;
    end else if (commit) begin
      acc_q <= '0;
    end else if (s1_clean) begin
      for (int unsigned b = 0; b < NUM_TRIG; b++) begin
        if (passed[b]) begin
          acc_q[b] <= acc_next[b];
        end
      end
    end
  end

  // Decision outputs
  logic [NUM_TRIG-1:0] trig;

  assign trig = s1_clean ? (passed & fire) : '0;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      dec.valid <= 1'b0;
    end else begin
      dec.valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    dec.ctx       <= s1_ctx;
    dec.gen       <= s1_gen;
    dec.score     <= s1_score;
    dec.out       <= s1_out;
    dec.trig      <= trig;
    dec.accept    <= |trig;
    dec.candidate <= s1_candidate;
  end

endmodule
