// Assertions of the feature former, bound into every ashl_feat
module ashl_feat_chk
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic sorted_valid_i,
    input logic sorted_bank_i,
    input logic ahead_valid_i,
    input logic ahead_bank_i,
    input logic feat_valid_i,
    input logic feat_beat_i,
    input crossing_ctx_t feat_ctx_i,
    input logic load_rd_valid_i,
    input logic [PAIR_W-1:0] load_rdata_i,
    input logic [CHECK_W-1:0] load_rcheck_i
);

  // Datapath run history
  logic [LAT_FEAT-1:0] run_q;

  always_ff @(posedge clk_i) begin
    run_q <= {run_q[LAT_FEAT-2:0], dp_rst_ni};
  end

  // Sorted crossings must come at least two cycles apart, because the held crossing
  // is needed until beat 1 is picked.
  a_sorted_spacing :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) sorted_valid_i |=> !sorted_valid_i);

  // Look-ahead matches the sorter
  a_ahead_valid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) sorted_valid_i == ahead_valid_i);

  a_ahead_bank :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      sorted_valid_i |-> sorted_bank_i == ahead_bank_i);

  // Beat timing
  a_beat0_after_sorted :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) $past(
      sorted_valid_i, LAT_FEAT - 1
  ) && (&run_q[LAT_FEAT-2:0]) |-> feat_valid_i && !feat_beat_i);

  a_beat1_after_sorted :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) $past(
      sorted_valid_i, LAT_FEAT
  ) && (&run_q) |-> feat_valid_i && feat_beat_i);

  a_beat0_has_sorted :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) feat_valid_i && !feat_beat_i |-> $past(
      sorted_valid_i, LAT_FEAT - 1
  ));

  a_beat1_has_sorted :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) feat_valid_i && feat_beat_i |-> $past(
      sorted_valid_i, LAT_FEAT
  ));

  a_beats_back_to_back :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) feat_valid_i && feat_beat_i |-> $past(
      feat_valid_i && !feat_beat_i
  ));

  // Beat contexts
  a_same_crossing :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      feat_valid_i && feat_beat_i |-> feat_ctx_i.xid == $past(
      feat_ctx_i.xid
  ) && feat_ctx_i.bank == $past(
      feat_ctx_i.bank
  ) && (feat_ctx_i.flags & $past(
      feat_ctx_i.flags
  )) == $past(
      feat_ctx_i.flags
  ) && (feat_ctx_i.sbe || !$past(
      feat_ctx_i.sbe
  )));

  // Read-back timing
  a_read_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, LOAD_RD_LAT
  ) && !$past(
      load_rd_valid_i, LOAD_RD_LAT
  ) |-> load_rdata_i == '0 && load_rcheck_i == '0);

endmodule

bind ashl_feat ashl_feat_chk u_feat_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dp_rst_ni      (dp_rst_ni),
    .sorted_valid_i (sorted.valid),
    .sorted_bank_i  (sorted.ctx.bank),
    .ahead_valid_i  (ahead_valid_q[LAT_SORT-1]),
    .ahead_bank_i   (ahead_bank_q[LAT_SORT-1]),
    .feat_valid_i   (feat.valid),
    .feat_beat_i    (feat.beat),
    .feat_ctx_i     (feat.ctx),
    .load_rd_valid_i(load.request.rd_valid),
    .load_rdata_i   (load.rdata_feat),
    .load_rcheck_i  (load.rcheck_feat)
);
