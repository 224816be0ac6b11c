// Ashland-BDT datapath and control, shared by the standalone and cascade tops.
// The units are chained by strobes on a fixed schedule counted from the T0 of
// each crossing, so nothing here can stall. The register block owns the soft
// datapath reset, and the banked model storage and the load bus stay on the
// hardware reset.
module ashl_bdt_core
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic              [NUM_LANES*LANE_W-1:0] link_data_i,
    input  logic              [       NUM_LANES-1:0] link_valid_i,
    input  logic              [       NUM_LANES-1:0] link_sof_i,
    input  logic                                     marker_i,
    input  logic              [           XID_W-1:0] marker_xid_i,
    input  logic              [        NUM_VETO-1:0] veto_i,
           ashl_axil_if.slave                        axi,
    output logic                                     dec_valid_o,
    output logic              [      DEC_WORD_W-1:0] dec_word_o,
    output logic                                     mon_valid_o,
    output logic                                     mon_sop_o,
    output logic              [           MON_W-1:0] mon_data_o,
    input  logic                                     casc_in_valid_i,
    input  logic              [          CASC_W-1:0] casc_in_data_i,
    output logic                                     casc_out_valid_o,
    output logic              [          CASC_W-1:0] casc_out_data_o,
    output logic                                     irq_o
);

  logic dp_rst_request_n;
  logic dp_rst_n;

  ashl_csr_if csr ();
  ashl_model_request_if model_request ();
  ashl_bank_if bank ();
  ashl_load_if load ();
  ashl_seq_if seq ();
  ashl_rx_event_if rx_events ();
  ashl_link_if link_beats ();
  ashl_obj_if unpacked ();
  ashl_sorted_if sorted ();
  ashl_feat_if feat ();
  ashl_feature_file_if feature_file ();
  ashl_engine_sum_if engine_sums ();
  ashl_score_if class_scores ();
  ashl_xform_out_if xform_out ();
  ashl_dec_if decision ();
  ashl_release_if released ();
  ashl_reg_request_if mon_page ();

  logic [NUM_LANES*LANE_W-1:0] rx_link_data;
  logic [NUM_LANES-1:0] rx_link_valid;
  logic [NUM_LANES-1:0] rx_link_sof;
  rx_cfg_t rx_cfg;

  // Datapath reset
  assign dp_rst_n = rst_ni && dp_rst_request_n;

  // Control units
  ashl_regs #(
      .CASCADE(CASCADE)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi          (axi),
      .csr          (csr),
      .model_request(model_request),
      .reg_request  (mon_page),
      .dp_rst_no    (dp_rst_request_n),
      .irq_o        (irq_o)
  );

  ashl_model #(
      .CASCADE(CASCADE)
  ) u_model (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .csr   (csr),
      .model_request  (model_request),
      .bank  (bank),
      .load  (load)
  );

  // Front end
  ashl_rx u_rx (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_n),
      .link_data_i (rx_link_data),
      .link_valid_i(rx_link_valid),
      .link_sof_i  (rx_link_sof),
      .marker_i    (marker_i),
      .marker_xid_i(marker_xid_i),
      .cfg_i       (rx_cfg),
      .events      (rx_events),
      .bank        (bank),
      .seq         (seq),
      .beats       (link_beats)
  );

  // Receiver settings and events
  assign rx_cfg.rx_offset = csr.cfg.rx_offset;
  assign rx_cfg.lane_enable = csr.cfg.lane_enable;
  assign rx_cfg.lock_good = csr.cfg.lock_good;
  assign rx_cfg.lock_bad = csr.cfg.lock_bad;

  assign csr.lane_crc = rx_events.lane_crc;
  assign csr.lane_length = rx_events.lane_length;
  assign csr.lane_timing = rx_events.lane_timing;
  assign csr.lane_xid = rx_events.lane_xid;
  assign csr.marker_error = rx_events.marker_error;
  assign csr.lock_lost = rx_events.lock_lost;
  assign csr.seq_locked_event = rx_events.seq_locked_event;
  assign csr.seq_locked = rx_events.seq_locked;
  assign csr.lane_locked = rx_events.lane_locked;

  // Link payloads as object slots
  if ($bits(obj_t) != PAYLOAD_W) begin : g_obj_width
    $error("ashl_bdt_core: an object slot must fill the link payload");
  end

  assign unpacked.valid = link_beats.valid;
  assign unpacked.sof   = link_beats.sof;
  assign unpacked.eof   = link_beats.eof;
  assign unpacked.word  = link_beats.word;
  assign unpacked.ctx   = link_beats.ctx;

  for (genvar n = 0; n < NUM_LANES; n++) begin : g_obj
    assign unpacked.obj[n] = obj_t'(link_beats.payload[n]);
  end

  ashl_sort u_sort (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_n),
      .obj      (unpacked),
      .load     (load),
      .sorted   (sorted)
  );

  ashl_feat u_feat (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_n),
      .obj      (unpacked),
      .sorted   (sorted),
      .load     (load),
      .feat     (feat)
  );

  // Broadcast and tree engines
  ashl_bcast u_bcast (
      .clk_i       (clk_i),
      .dp_rst_ni   (dp_rst_n),
      .feat        (feat),
      .feature_file(feature_file)
  );

  ashl_tree u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_n),
      .feature_file(feature_file),
      .load        (load),
      .engine_sums (engine_sums)
  );

  // Back end
  ashl_score #(
      .CASCADE(CASCADE)
  ) u_score (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dp_rst_ni       (dp_rst_n),
      .seq_locked_i    (csr.seq_locked),
      .marker_i        (marker_i),
      .marker_xid_i    (marker_xid_i),
      .casc_ignore_i   (csr.cfg.casc_ignore),
      .casc_wait_i     (csr.cfg.casc_wait),
      .casc_in_valid_i (casc_in_valid_i),
      .casc_in_data_i  (casc_in_data_i),
      .casc_out_valid_o(casc_out_valid_o),
      .casc_out_data_o (casc_out_data_o),
      .engine_sums     (engine_sums),
      .load            (load),
      .score           (class_scores)
  );

  ashl_xform u_xform (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_n),
      .score    (class_scores),
      .load     (load),
      .xform_out(xform_out)
  );

  if (CASCADE) begin : g_result
    ashl_casc_result u_result (
        .csr(csr),
        .xform_out(xform_out),
        .dec(decision)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // The cascade top has no veto inputs.
    logic unused_veto;
    assign unused_veto = ^veto_i;
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_decision
    ashl_dec u_dec (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .dp_rst_ni(dp_rst_n),
        .veto_i   (veto_i),
        .csr      (csr),
        .xform_out(xform_out),
        .dec      (decision)
    );
  end

  ashl_lat u_lat (
      .clk_i      (clk_i),
      .dp_rst_ni  (dp_rst_n),
      .csr        (csr),
      .seq        (seq),
      .dec        (decision),
      .dec_valid_o(dec_valid_o),
      .dec_word_o (dec_word_o),
      .mon_valid_o(mon_valid_o),
      .mon_sop_o  (mon_sop_o),
      .mon_data_o (mon_data_o),
      .releases   (released)
  );

  // Monitor and playback injector
  ashl_mon #(
      .CASCADE(CASCADE)
  ) u_mon (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_n),
      .req         (mon_page),
      .csr         (csr),
      .seq         (seq),
      .feat        (feat),
      .releases    (released),
      .link_data_i (link_data_i),
      .link_valid_i(link_valid_i),
      .link_sof_i  (link_sof_i),
      .link_data_o (rx_link_data),
      .link_valid_o(rx_link_valid),
      .link_sof_o  (rx_link_sof)
  );

endmodule
