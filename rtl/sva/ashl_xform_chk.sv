// Assertions of the output transform, bound into every ashl_xform
module ashl_xform_chk
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        dp_rst_ni,
    input logic                        score_valid,
    input crossing_ctx_t               score_ctx,
    input logic          [  GEN_W-1:0] score_gen,
    input logic                        xout_valid,
    input crossing_ctx_t               xout_ctx,
    input logic          [  GEN_W-1:0] xout_gen,
    input logic          [  ST_NORM:1] stage_valid,
    input xform_ctrl_t   [  ST_NORM:1] stage_ctrl,
    input logic                        rd_valid,
    input logic          [ PAIR_W-1:0] rdata,
    input logic          [CHECK_W-1:0] rcheck
);

  // We keep the input history in registers, because a long $past is slow in simulation.
  logic [LAT_XFORM:1] valid_stages;
  logic [ST_NORM:1] bank_stages;
  crossing_ctx_t ctx_stages[LAT_XFORM+1];
  logic [GEN_W-1:0] gen_stages[LAT_XFORM+1];

  always_ff @(posedge clk_i) begin
    valid_stages  <= {valid_stages[LAT_XFORM-1:1], score_valid};
    bank_stages   <= {bank_stages[ST_NORM-1:1], score_ctx.bank};
    ctx_stages[1] <= score_ctx;
    gen_stages[1] <= score_gen;
    for (int n = 2; n <= LAT_XFORM; n++) begin
      ctx_stages[n] <= ctx_stages[n-1];
      gen_stages[n] <= gen_stages[n-1];
    end
  end

  // Fixed latency per crossing
  a_latency :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    score_valid |-> ##LAT_XFORM xout_valid);

  a_no_extra :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) xout_valid |-> valid_stages[LAT_XFORM]);

  a_context :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    xout_valid |-> xout_ctx.xid == ctx_stages[LAT_XFORM].xid
                   && xout_ctx.bank == ctx_stages[LAT_XFORM].bank
                   && xout_gen == gen_stages[LAT_XFORM]);

  a_flags_kept :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    xout_valid |-> (xout_ctx.flags & ctx_stages[LAT_XFORM].flags) == ctx_stages[LAT_XFORM].flags
                   && (xout_ctx.sbe || !ctx_stages[LAT_XFORM].sbe));

  // Stage banks follow crossings
  for (genvar n = 1; n <= ST_NORM; n++) begin : g_stage
    a_stage_bank :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      stage_valid[n] |-> stage_ctrl[n].bank == bank_stages[n]);
  end

  // Free side-buffer slot
  a_slots :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) score_valid |-> $countones(
      stage_valid[ST_NORM-1:1]
  ) < CROSSING_SLOTS);

  // Read-back timing
  a_read_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rdata != '0 || rcheck != '0) |-> $past(
      rd_valid, LOAD_RD_LAT
  ));

endmodule

bind ashl_xform ashl_xform_chk u_ashl_xform_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .dp_rst_ni  (dp_rst_ni),
    .score_valid(score.valid),
    .score_ctx  (score.ctx),
    .score_gen  (score.gen),
    .xout_valid (xform_out.valid),
    .xout_ctx   (xform_out.ctx),
    .xout_gen   (xform_out.gen),
    .stage_valid(valid_q),
    .stage_ctrl (ctrl_q),
    .rd_valid   (load.request.rd_valid),
    .rdata      (load.rdata_xform),
    .rcheck     (load.rcheck_xform)
);
