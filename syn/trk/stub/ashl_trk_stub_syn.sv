// Flat-port shell around ashl_trk_stub for synthesis and lint
module ashl_trk_stub_syn
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    input logic link_valid_i,
    input logic link_sof_i,
    input logic link_eof_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] link_word_i,
    input ashl_pkg::crossing_ctx_t link_ctx_i,
    input logic [ashl_pkg::NUM_LANES-1:0][ashl_pkg::PAYLOAD_W-1:0] link_payload_i,
    input trk_scalars_t [1:0] items_scalars_i,
    input trk_scalar_err_t [1:0] items_err_i,
    output logic hits_valid_o,
    output trk_ctx_t hits_ctx_o,
    output logic [NUM_LAYERS-1:0][NUM_SS-1:0] hits_hits_o,
    input logic hits_rd_valid_i,
    input logic [COPY_W-1:0] hits_rd_copy_i,
    output logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] hits_rd_count_o,
    output stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] hits_rd_entry_o
);

  ashl_link_if link_bus ();
  ashl_trk_items_if items_bus ();
  ashl_trk_hits_if hits_bus ();

  assign link_bus.valid = link_valid_i;
  assign link_bus.sof = link_sof_i;
  assign link_bus.eof = link_eof_i;
  assign link_bus.word = link_word_i;
  assign link_bus.ctx = link_ctx_i;
  assign link_bus.payload = link_payload_i;

  assign items_bus.scalars = items_scalars_i;
  assign items_bus.err = items_err_i;

  assign hits_valid_o = hits_bus.valid;
  assign hits_ctx_o = hits_bus.ctx;
  assign hits_hits_o = hits_bus.hits;
  assign hits_bus.rd_valid = hits_rd_valid_i;
  assign hits_bus.rd_copy = hits_rd_copy_i;
  assign hits_rd_count_o = hits_bus.rd_count;
  assign hits_rd_entry_o = hits_bus.rd_entry;

  ashl_trk_stub u_stub (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_ni),
      .link     (link_bus),
      .items    (items_bus),
      .hits     (hits_bus)
  );

endmodule
