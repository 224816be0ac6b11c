// Assertions for the feature broadcast
module ashl_bcast_chk
  import ashl_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic                                 clk_i,
    input logic                                 dp_rst_ni,
    input logic                                 feat_valid,
    input logic                                 feat_beat,
    input logic                                 file_valid,
    input logic                                 file_beat,
    input logic                                 file_copy,
    input logic [ENGINES-1:0][NUM_FEATURES-1:0] file_wr
);

  // Beat pairs, beat 0 first
  a_beat_pair :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    feat_valid && !feat_beat |=> feat_valid && feat_beat);

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) feat_valid && feat_beat |-> $past(
      feat_valid && !feat_beat
  ));

  // One crossing per slot
  for (genvar d = 1; d < SLOT_CYCLES; d++) begin : g_spacing
    a_spacing :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni) feat_valid && !feat_beat |-> !$past(
        feat_valid && !feat_beat, d
    ));
  end

  // One file copy per crossing
  a_copy_held :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    file_valid && file_beat |-> file_copy == $past(
      file_copy
  ));

  // One write per file entry
  for (genvar e = 0; e < ENGINES; e++) begin : g_entries
    a_entries_once :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      file_valid && file_beat |-> ((file_wr[e] & $past(
        file_wr[e]
    )) == '0) && ((file_wr[e] | $past(
        file_wr[e]
    )) == '1));
  end

endmodule

bind ashl_bcast ashl_bcast_chk #(
    .ENGINES(ENGINES)
) u_bcast_chk (
    .clk_i     (clk_i),
    .dp_rst_ni (dp_rst_ni),
    .feat_valid(feat.valid),
    .feat_beat (feat.beat),
    .file_valid(feature_file.valid),
    .file_beat (feature_file.beat),
    .file_copy (feature_file.copy),
    .file_wr   (feature_file.wr)
);
