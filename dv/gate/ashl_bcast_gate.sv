// Feature broadcast netlist behind the RTL ports, for gate-level simulation only
module ashl_bcast
  import ashl_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic                      clk_i,
    input logic                      dp_rst_ni,
          ashl_feat_if.snk           feat,
          ashl_feature_file_if.bcast feature_file
);

  // The netlist drives every engine of the block
  if (ENGINES != NUM_ENGINES) begin : g_engines
    $error("ashl_bcast netlist is synthesized with ENGINES = NUM_ENGINES");
  end

  ashl_bcast_netlist u_netlist (
      .clk_i                 (clk_i),
      .dp_rst_ni             (dp_rst_ni),
      .\feat.valid           (feat.valid),
      .\feat.beat            (feat.beat),
      .\feat.ctx             (feat.ctx),
      .\feat.feature         (feat.feature),
      .\feature_file.valid   (feature_file.valid),
      .\feature_file.beat    (feature_file.beat),
      .\feature_file.copy    (feature_file.copy),
      .\feature_file.ctx     (feature_file.ctx),
      .\feature_file.lane_a  (feature_file.lane_a),
      .\feature_file.lane_b  (feature_file.lane_b),
      .\feature_file.wr      (feature_file.wr),
      .\feature_file.sel_b   (feature_file.sel_b),
      .\feature_file.zero    (feature_file.zero),
      .\feature_file.windows (feature_file.windows)
  );

endmodule
