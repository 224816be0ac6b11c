// Decisions of the cascade build, taken straight from the transform
module ashl_casc_result
  import ashl_pkg::*;
(
    ashl_csr_if.dec  csr,
    ashl_xout_if.snk xout,
    ashl_dec_if.src  dec
);

  assign dec.valid = xout.valid;
  assign dec.ctx = xout.ctx;
  assign dec.gen = xout.gen;
  assign dec.score = xout.score;
  assign dec.out = xout.out;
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
