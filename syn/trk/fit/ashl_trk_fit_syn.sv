// Flat-port shell around ashl_trk_fit for synthesis
module ashl_trk_fit_syn
  import ashl_trk_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     dp_rst_ni,
    input  logic                                     slots_valid_i,
    input  trk_ctx_t                                 slots_ctx_i,
    input  slot_t         [           NUM_SLOTS-1:0] slots_slot_i,
    input  trk_load_req_t                            load_request_i,
    output logic          [         LOAD_DATA_W-1:0] load_rdata_o,
    output logic          [        LOAD_CHECK_W-1:0] load_rcheck_o,
    output logic                                     fits_valid_o,
    output logic                                     fits_sof_o,
    output logic                                     fits_eof_o,
    output logic          [ashl_pkg::WORD_IDX_W-1:0] fits_beat_o,
    output trk_ctx_t                                 fits_ctx_o,
    output fit_t          [         NUM_FITTERS-1:0] fits_result_o
);

  ashl_trk_slot_if slot_bus ();
  ashl_trk_load_if load_bus ();
  ashl_trk_fit_if fit_bus ();

  assign slot_bus.valid = slots_valid_i;
  assign slot_bus.ctx = slots_ctx_i;
  assign slot_bus.slot = slots_slot_i;

  assign load_bus.request = load_request_i;
  assign load_rdata_o = load_bus.rdata_fit;
  assign load_rcheck_o = load_bus.rcheck_fit;

  assign fits_valid_o = fit_bus.valid;
  assign fits_sof_o = fit_bus.sof;
  assign fits_eof_o = fit_bus.eof;
  assign fits_beat_o = fit_bus.beat;
  assign fits_ctx_o = fit_bus.ctx;
  assign fits_result_o = fit_bus.result;

  ashl_trk_fit u_fit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .slots    (slot_bus),
      .load     (load_bus),
      .fits     (fit_bus)
  );

endmodule
