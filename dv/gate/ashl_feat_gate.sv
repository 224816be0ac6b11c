// Feature former netlist behind the RTL ports, for gate-level simulation only
module ashl_feat
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_obj_if.snk obj,
    ashl_sorted_if.snk sorted,
    ashl_load_if.feat load,
    ashl_feat_if.src feat
);

  ashl_feat_netlist u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dp_rst_ni         (dp_rst_ni),
      .\obj.valid        (obj.valid),
      .\obj.sof          (obj.sof),
      .\obj.eof          (obj.eof),
      .\obj.word         (obj.word),
      .\obj.ctx          (obj.ctx),
      .\obj.obj          (obj.obj),
      .\sorted.valid     (sorted.valid),
      .\sorted.ctx       (sorted.ctx),
      .\sorted.top       (sorted.top),
      .\sorted.sum       (sorted.sum),
      .\sorted.count     (sorted.count),
      .\load.request     (load.request),
      .\load.rdata_feat  (load.rdata_feat),
      .\load.rcheck_feat (load.rcheck_feat),
      .\feat.valid       (feat.valid),
      .\feat.beat        (feat.beat),
      .\feat.ctx         (feat.ctx),
      .\feat.feature     (feat.feature)
  );

endmodule
