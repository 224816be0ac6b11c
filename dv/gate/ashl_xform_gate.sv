// Transform netlist behind the RTL ports, for gate-level simulation only
module ashl_xform
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              dp_rst_ni,
          ashl_score_if.snk  score,
          ashl_load_if.xform load,
          ashl_xout_if.src   xout
);

  ashl_xform_netlist u_netlist (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dp_rst_ni          (dp_rst_ni),
      .\score.valid       (score.valid),
      .\score.ctx         (score.ctx),
      .\score.gen         (score.gen),
      .\score.score       (score.score),
      .\score.xsum        (score.xsum),
      .\load.request      (load.request),
      .\load.rdata_xform  (load.rdata_xform),
      .\load.rcheck_xform (load.rcheck_xform),
      .\xout.valid        (xout.valid),
      .\xout.ctx          (xout.ctx),
      .\xout.gen          (xout.gen),
      .\xout.score        (xout.score),
      .\xout.out          (xout.out)
  );

endmodule
