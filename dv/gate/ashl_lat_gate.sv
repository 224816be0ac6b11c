// Latency controller netlist behind the RTL ports, for gate-level simulation only
module ashl_lat
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    ashl_csr_if.lat csr,
    ashl_seq_if.snk seq,
    ashl_dec_if.snk dec,
    output logic dec_valid_o,
    output logic [DEC_WORD_W-1:0] dec_word_o,
    output logic mon_valid_o,
    output logic mon_sop_o,
    output logic [MON_W-1:0] mon_data_o,
    ashl_release_if.src releases
);

  ashl_lat_netlist u_netlist (
      .clk_i               (clk_i),
      .dp_rst_ni           (dp_rst_ni),
      .dec_valid_o         (dec_valid_o),
      .dec_word_o          (dec_word_o),
      .mon_valid_o         (mon_valid_o),
      .mon_sop_o           (mon_sop_o),
      .mon_data_o          (mon_data_o),
      .\csr.cfg            (csr.cfg),
      .\csr.link_flagged   (csr.link_flagged),
      .\csr.model_sbe      (csr.model_sbe),
      .\csr.model_dbe      (csr.model_dbe),
      .\csr.missing        (csr.missing),
      .\csr.xform_flagged  (csr.xform_flagged),
      .\csr.cascade_error  (csr.cascade_error),
      .\seq.t0             (seq.t0),
      .\seq.xid            (seq.xid),
      .\dec.valid          (dec.valid),
      .\dec.ctx            (dec.ctx),
      .\dec.gen            (dec.gen),
      .\dec.trig           (dec.trig),
      .\dec.accept         (dec.accept),
      .\dec.candidate      (dec.candidate),
      .\dec.score          (dec.score),
      .\dec.out            (dec.out),
      .\releases.valid     (releases.valid),
      .\releases.word      (releases.word),
      .\releases.gen       (releases.gen),
      .\releases.candidate (releases.candidate),
      .\releases.score     (releases.score),
      .\releases.out       (releases.out)
  );

endmodule
