// Feature broadcast netlist behind the RTL ports, for gate-level simulation only
module ashl_bcast
  import ashl_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic               clk_i,
    input logic               dp_rst_ni,
          ashl_feat_if.snk    feat,
          ashl_ffile_if.bcast ffile
);

  // The netlist drives every engine of the block
  if (ENGINES != NUM_ENGINES) begin : g_engines
    $error("ashl_bcast netlist is synthesized with ENGINES = NUM_ENGINES");
  end

  ashl_bcast_netlist u_netlist (
      .clk_i          (clk_i),
      .dp_rst_ni      (dp_rst_ni),
      .\feat.valid    (feat.valid),
      .\feat.beat     (feat.beat),
      .\feat.ctx      (feat.ctx),
      .\feat.feature  (feat.feature),
      .\ffile.valid   (ffile.valid),
      .\ffile.beat    (ffile.beat),
      .\ffile.copy    (ffile.copy),
      .\ffile.ctx     (ffile.ctx),
      .\ffile.lane_a  (ffile.lane_a),
      .\ffile.lane_b  (ffile.lane_b),
      .\ffile.wr      (ffile.wr),
      .\ffile.sel_b   (ffile.sel_b),
      .\ffile.zero    (ffile.zero),
      .\ffile.windows (ffile.windows)
  );

endmodule
