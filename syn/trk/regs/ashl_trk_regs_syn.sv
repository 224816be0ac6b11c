// Flat-port shell around ashl_trk_regs for synthesis
module ashl_trk_regs_syn
  import ashl_pkg::AXI_ADDR_W;
  import ashl_pkg::AXI_DATA_W;
  import ashl_pkg::NUM_LANES;
  import ashl_pkg::FLAG_W;
  import ashl_pkg::rx_cfg_t;
  import ashl_trk_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         axi_awvalid_i,
    output logic                         axi_awready_o,
    input  logic     [   AXI_ADDR_W-1:0] axi_awaddr_i,
    input  logic                         axi_wvalid_i,
    output logic                         axi_wready_o,
    input  logic     [   AXI_DATA_W-1:0] axi_wdata_i,
    input  logic     [              3:0] axi_wstrb_i,
    output logic                         axi_bvalid_o,
    input  logic                         axi_bready_i,
    output logic     [              1:0] axi_bresp_o,
    input  logic                         axi_arvalid_i,
    output logic                         axi_arready_o,
    input  logic     [   AXI_ADDR_W-1:0] axi_araddr_i,
    output logic                         axi_rvalid_o,
    input  logic                         axi_rready_i,
    output logic     [   AXI_DATA_W-1:0] axi_rdata_o,
    output logic     [              1:0] axi_rresp_o,
    input  logic     [    NUM_LANES-1:0] lane_crc_i,
    input  logic     [    NUM_LANES-1:0] lane_length_i,
    input  logic     [    NUM_LANES-1:0] lane_timing_i,
    input  logic     [    NUM_LANES-1:0] lane_xid_i,
    input  logic                         marker_error_i,
    input  logic                         lock_lost_i,
    input  logic                         seq_locked_evt_i,
    input  logic                         seq_locked_i,
    input  logic     [    NUM_LANES-1:0] lane_locked_i,
    output rx_cfg_t                      rx_cfg_o,
    output logic                         soft_reset_o,
    output logic     [        LAT_W-1:0] latency_o,
    output logic     [       FLAG_W-1:0] error_mask_o,
    output logic                         mreq_req_o,
    output logic                         mreq_we_o,
    output logic     [   AXI_ADDR_W-1:0] mreq_addr_o,
    output logic     [   AXI_DATA_W-1:0] mreq_wdata_o,
    input  logic                         mreq_ack_i,
    input  logic                         mreq_err_i,
    input  logic     [   AXI_DATA_W-1:0] mreq_rdata_i,
    input  logic                         swap_armed_i,
    input  logic                         swap_draining_i,
    input  logic                         swap_done_i,
    input  logic                         shadow_write_refused_i,
    input  logic                         swap_cancelled_i,
    input  logic                         release_valid_i,
    input  trk_ctx_t                     release_ctx_i,
    input  logic     [TRACK_COUNT_W-1:0] release_tracks_i,
    output logic                         dp_rst_no,
    output logic                         irq_o
);

  ashl_axil_if axi_bus ();
  ashl_rx_event_if event_bus ();
  ashl_trk_csr_if csr_bus ();
  ashl_model_request_if mreq_bus ();
  ashl_trk_release_if release_bus ();

  ashl_axil_flat u_axil (
      .awvalid_i(axi_awvalid_i),
      .awready_o(axi_awready_o),
      .awaddr_i (axi_awaddr_i),
      .wvalid_i (axi_wvalid_i),
      .wready_o (axi_wready_o),
      .wdata_i  (axi_wdata_i),
      .wstrb_i  (axi_wstrb_i),
      .bvalid_o (axi_bvalid_o),
      .bready_i (axi_bready_i),
      .bresp_o  (axi_bresp_o),
      .arvalid_i(axi_arvalid_i),
      .arready_o(axi_arready_o),
      .araddr_i (axi_araddr_i),
      .rvalid_o (axi_rvalid_o),
      .rready_i (axi_rready_i),
      .rdata_o  (axi_rdata_o),
      .rresp_o  (axi_rresp_o),
      .axi      (axi_bus)
  );

  assign event_bus.lane_crc = lane_crc_i;
  assign event_bus.lane_length = lane_length_i;
  assign event_bus.lane_timing = lane_timing_i;
  assign event_bus.lane_xid = lane_xid_i;
  assign event_bus.marker_error = marker_error_i;
  assign event_bus.lock_lost = lock_lost_i;
  assign event_bus.seq_locked_event = seq_locked_evt_i;
  assign event_bus.seq_locked = seq_locked_i;
  assign event_bus.lane_locked = lane_locked_i;

  assign soft_reset_o = csr_bus.soft_reset;
  assign latency_o = csr_bus.latency;
  assign error_mask_o = csr_bus.error_mask;

  assign mreq_req_o = mreq_bus.req;
  assign mreq_we_o = mreq_bus.we;
  assign mreq_addr_o = mreq_bus.addr;
  assign mreq_wdata_o = mreq_bus.wdata;
  assign mreq_bus.ack = mreq_ack_i;
  assign mreq_bus.err = mreq_err_i;
  assign mreq_bus.rdata = mreq_rdata_i;
  assign mreq_bus.swap_armed = swap_armed_i;
  assign mreq_bus.swap_draining = swap_draining_i;
  assign mreq_bus.swap_done = swap_done_i;
  assign mreq_bus.shadow_write_refused = shadow_write_refused_i;
  assign mreq_bus.swap_cancelled = swap_cancelled_i;

  assign release_bus.valid = release_valid_i;
  assign release_bus.ctx = release_ctx_i;
  assign release_bus.tracks = release_tracks_i;

  ashl_trk_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi          (axi_bus),
      .rx_event     (event_bus),
      .rx_cfg_o     (rx_cfg_o),
      .csr          (csr_bus),
      .model_request(mreq_bus),
      .frames       (release_bus),
      .dp_rst_no    (dp_rst_no),
      .irq_o        (irq_o)
  );

endmodule
