// Decisions of the cascade build, taken straight from the transform
module ashl_casc_result
  import ashl_pkg::*;
(
    ashl_csr_if.dec csr,
    ashl_xform_out_if.snk xform_out,
    ashl_dec_if.src dec
);

  assign dec.valid = xform_out.valid;
  assign dec.ctx = xform_out.ctx;
  assign dec.gen = xform_out.gen;
  assign dec.score = xform_out.score;
  assign dec.out = xform_out.out;
  assign dec.trig = '0;
  assign dec.candidate = '0;
  assign dec.accept = 1'b0;

  assign csr.menu_pending = 1'b0;
  assign csr.menu_first_xid = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Menu, refused in this build
  logic unused_menu;
  assign unused_menu = ^{csr.cfg, csr.menu, csr.menu_commit};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
