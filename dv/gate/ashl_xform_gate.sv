// Transform netlist behind the RTL ports, for gate-level simulation only
module ashl_xform
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 dp_rst_ni,
          ashl_score_if.snk     score,
          ashl_load_if.xform    load,
          ashl_xform_out_if.src xform_out
);

  ashl_xform_netlist u_netlist (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dp_rst_ni          (dp_rst_ni),
      .\score.valid       (score.valid),
      .\score.ctx         (score.ctx),
      .\score.gen         (score.gen),
      .\score.score       (score.score),
      .\score.exact_sum   (score.exact_sum),
      .\load.request      (load.request),
      .\load.rdata_xform  (load.rdata_xform),
      .\load.rcheck_xform (load.rcheck_xform),
      .\xform_out.valid   (xform_out.valid),
      .\xform_out.ctx     (xform_out.ctx),
      .\xform_out.gen     (xform_out.gen),
      .\xform_out.score   (xform_out.score),
      .\xform_out.out     (xform_out.out)
  );

endmodule
