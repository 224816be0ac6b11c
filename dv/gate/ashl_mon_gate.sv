// Monitor netlist behind the RTL ports, for gate-level simulation only
module ashl_mon
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_reg_request_if.slave req,
    ashl_csr_if.monitor csr,
    ashl_seq_if.mon seq,
    ashl_feat_if.mon feat,
    ashl_release_if.mon releases,
    input logic [NUM_LANES*LANE_W-1:0] link_data_i,
    input logic [NUM_LANES-1:0] link_valid_i,
    input logic [NUM_LANES-1:0] link_sof_i,
    output logic [NUM_LANES*LANE_W-1:0] link_data_o,
    output logic [NUM_LANES-1:0] link_valid_o,
    output logic [NUM_LANES-1:0] link_sof_o
);

  // dv/gate/tb_build.sh gives the build the netlist was synthesized for
  if (CASCADE != `ASHL_MON_NETLIST_CASCADE) begin : g_build
    $error("ashl_mon netlist is synthesized for the other build");
  end

  ashl_mon_netlist u_netlist (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dp_rst_ni           (dp_rst_ni),
      .link_data_i         (link_data_i),
      .link_valid_i        (link_valid_i),
      .link_sof_i          (link_sof_i),
      .link_data_o         (link_data_o),
      .link_valid_o        (link_valid_o),
      .link_sof_o          (link_sof_o),
      .\req.req            (req.req),
      .\req.we             (req.we),
      .\req.addr           (req.addr),
      .\req.wdata          (req.wdata),
      .\req.ack            (req.ack),
      .\req.err            (req.err),
      .\req.rdata          (req.rdata),
      .\csr.cfg            (csr.cfg),
      .\csr.rate_done      (csr.rate_done),
      .\csr.spy_frozen     (csr.spy_frozen),
      .\csr.pb_done        (csr.pb_done),
      .\seq.t0             (seq.t0),
      .\seq.xid            (seq.xid),
      .\seq.locked         (seq.locked),
      .\seq.slot_start     (seq.slot_start),
      .\seq.slot_xid       (seq.slot_xid),
      .\feat.valid         (feat.valid),
      .\feat.beat          (feat.beat),
      .\feat.ctx           (feat.ctx),
      .\feat.feature       (feat.feature),
      .\releases.valid     (releases.valid),
      .\releases.word      (releases.word),
      .\releases.gen       (releases.gen),
      .\releases.candidate (releases.candidate),
      .\releases.score     (releases.score),
      .\releases.out       (releases.out)
  );

endmodule
