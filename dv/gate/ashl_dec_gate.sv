// Decision unit netlist behind the RTL ports, for gate-level simulation only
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

  ashl_dec_netlist u_netlist (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dp_rst_ni           (dp_rst_ni),
      .veto_i              (veto_i),
      .\csr.cfg            (csr.cfg),
      .\csr.menu           (csr.menu),
      .\csr.menu_commit    (csr.menu_commit),
      .\csr.menu_pending   (csr.menu_pending),
      .\csr.menu_first_xid (csr.menu_first_xid),
      .\xform_out.valid    (xform_out.valid),
      .\xform_out.ctx      (xform_out.ctx),
      .\xform_out.gen      (xform_out.gen),
      .\xform_out.score    (xform_out.score),
      .\xform_out.out      (xform_out.out),
      .\dec.valid          (dec.valid),
      .\dec.ctx            (dec.ctx),
      .\dec.gen            (dec.gen),
      .\dec.trig           (dec.trig),
      .\dec.accept         (dec.accept),
      .\dec.candidate      (dec.candidate),
      .\dec.score          (dec.score),
      .\dec.out            (dec.out)
  );

endmodule
