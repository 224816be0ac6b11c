// Assertions for one track fitter
module ashl_trk_fit_unit_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic pipe_read,
    input logic pipe_bank,
    input logic load_wr_q,
    input logic load_rd_q,
    input logic load_bank_q,
    input logic read_pending_q,
    input logic sbe_o,
    input logic dbe_o,
    input logic valid_q
);

  // The load bus reaches only the shadow bank, which no fit reads
  a_bank_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
      (load_wr_q || load_rd_q) |-> !(pipe_read && (pipe_bank == load_bank_q)));

  a_read_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_wr_q && load_rd_q));

  a_read_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_rd_q |=> read_pending_q);

  // Error marks only for slots that read the memories
  a_sbe_valid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) sbe_o |-> valid_q);

  a_dbe_valid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) dbe_o |-> valid_q);

endmodule

bind ashl_trk_fit_unit ashl_trk_fit_unit_chk u_unit_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dp_rst_ni     (dp_rst_ni),
    .pipe_read     (valid_q[1]),
    .pipe_bank     (bank_q),
    .load_wr_q     (load_wr_q),
    .load_rd_q     (load_rd_q),
    .load_bank_q   (load_bank_q),
    .read_pending_q(read_pending_q),
    .sbe_o         (sbe_o),
    .dbe_o         (dbe_o),
    .valid_q       (valid_q[ErrorStage])
);
