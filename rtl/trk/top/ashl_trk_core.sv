// Track trigger core. The reused link receiver feeds the stub former, the
// matcher, the combination builder, the two fitters and the selector in a
// fixed schedule, and the output controller sends each crossing's frame at
// T0 + L. The register block and the model store sit beside the path.
module ashl_trk_core
  import ashl_pkg::NUM_LANES;
  import ashl_pkg::LANE_W;
  import ashl_pkg::XID_W;
  import ashl_pkg::rx_cfg_t;
  import ashl_trk_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [    NUM_LANES*LANE_W-1:0]     link_data_i,
    input  logic [           NUM_LANES-1:0]     link_valid_i,
    input  logic [           NUM_LANES-1:0]     link_sof_i,
    input  logic                                marker_i,
    input  logic [               XID_W-1:0]     marker_xid_i,
           ashl_axil_if.slave                   axi,
    output logic [NUM_OUT_LANES*OUT_LANE_W-1:0] trk_data_o,
    output logic [       NUM_OUT_LANES-1:0]     trk_valid_o,
    output logic [       NUM_OUT_LANES-1:0]     trk_sof_o,
    output logic                                irq_o
);

  // Buses between units
  ashl_rx_event_if rx_event_bus ();
  ashl_bank_if bank_bus ();
  ashl_seq_if seq_bus ();
  ashl_link_if link_bus ();
  ashl_trk_csr_if csr_bus ();
  ashl_model_request_if model_request_bus ();
  ashl_trk_load_if load_bus ();
  ashl_trk_items_if items_bus ();
  ashl_trk_hits_if hits_bus ();
  ashl_trk_road_if road_bus ();
  ashl_trk_slot_if slot_bus ();
  ashl_trk_fit_if fit_bus ();
  ashl_trk_track_if track_bus ();
  ashl_trk_release_if release_bus ();

  rx_cfg_t rx_cfg;
  logic dp_rst_request_n;
  logic dp_rst_n;

  // Datapath reset
  assign dp_rst_n = rst_ni && dp_rst_request_n;

  // Register block and model store
  ashl_trk_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi          (axi),
      .rx_event     (rx_event_bus),
      .rx_cfg_o     (rx_cfg),
      .csr          (csr_bus),
      .model_request(model_request_bus),
      .frames       (release_bus),
      .dp_rst_no    (dp_rst_request_n),
      .irq_o        (irq_o)
  );

  ashl_trk_model u_model (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr          (csr_bus),
      .model_request(model_request_bus),
      .bank         (bank_bus),
      .load         (load_bus),
      .items        (items_bus)
  );

  // Link receiver
  ashl_rx u_rx (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_n),
      .link_data_i (link_data_i),
      .link_valid_i(link_valid_i),
      .link_sof_i  (link_sof_i),
      .marker_i    (marker_i),
      .marker_xid_i(marker_xid_i),
      .cfg_i       (rx_cfg),
      .events      (rx_event_bus),
      .bank        (bank_bus),
      .seq         (seq_bus),
      .beats       (link_bus)
  );

  // Track path
  ashl_trk_stub u_stub (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_n),
      .link     (link_bus),
      .items    (items_bus),
      .hits     (hits_bus)
  );

  ashl_trk_match u_match (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_n),
      .hits     (hits_bus),
      .items    (items_bus),
      .load     (load_bus),
      .roads    (road_bus)
  );

  ashl_trk_comb u_comb (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_n),
      .roads    (road_bus),
      .lists    (hits_bus),
      .slots    (slot_bus)
  );

  ashl_trk_fit u_fit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_n),
      .slots    (slot_bus),
      .load     (load_bus),
      .fits     (fit_bus)
  );

  ashl_trk_sel u_sel (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_n),
      .fits     (fit_bus),
      .items    (items_bus),
      .tracks   (track_bus)
  );

  ashl_trk_out u_out (
      .clk_i      (clk_i),
      .dp_rst_ni  (dp_rst_n),
      .seq        (seq_bus),
      .csr        (csr_bus),
      .items      (items_bus),
      .tracks     (track_bus),
      .frames     (release_bus),
      .trk_data_o (trk_data_o),
      .trk_valid_o(trk_valid_o),
      .trk_sof_o  (trk_sof_o)
  );

endmodule
