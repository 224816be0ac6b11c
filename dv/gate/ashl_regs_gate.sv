// Register block netlist behind the RTL ports, for gate-level simulation only
module ashl_regs
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    ashl_axil_if.slave axi,
    ashl_csr_if.regs csr,
    ashl_mreq_if.regs mreq,
    ashl_rreq_if.master rreq,
    output logic dp_rst_no,
    output logic irq_o
);

  // dv/gate/tb_build.sh gives the build the netlist was synthesized for
  if (CASCADE != `ASHL_REGS_NETLIST_CASCADE) begin : g_build
    $error("ashl_regs netlist is synthesized for the other build");
  end

  ashl_regs_netlist u_netlist (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .dp_rst_no                  (dp_rst_no),
      .irq_o                      (irq_o),
      .\axi.awvalid               (axi.awvalid),
      .\axi.awaddr                (axi.awaddr),
      .\axi.wvalid                (axi.wvalid),
      .\axi.wdata                 (axi.wdata),
      .\axi.wstrb                 (axi.wstrb),
      .\axi.bready                (axi.bready),
      .\axi.arvalid               (axi.arvalid),
      .\axi.araddr                (axi.araddr),
      .\axi.rready                (axi.rready),
      .\axi.awready               (axi.awready),
      .\axi.wready                (axi.wready),
      .\axi.bvalid                (axi.bvalid),
      .\axi.bresp                 (axi.bresp),
      .\axi.arready               (axi.arready),
      .\axi.rvalid                (axi.rvalid),
      .\axi.rdata                 (axi.rdata),
      .\axi.rresp                 (axi.rresp),
      .\csr.cfg                   (csr.cfg),
      .\csr.menu                  (csr.menu),
      .\csr.menu_commit           (csr.menu_commit),
      .\csr.soft_reset            (csr.soft_reset),
      .\csr.lane_crc              (csr.lane_crc),
      .\csr.lane_length           (csr.lane_length),
      .\csr.lane_timing           (csr.lane_timing),
      .\csr.lane_xid              (csr.lane_xid),
      .\csr.marker_error          (csr.marker_error),
      .\csr.lock_lost             (csr.lock_lost),
      .\csr.seq_locked_evt        (csr.seq_locked_evt),
      .\csr.seq_locked            (csr.seq_locked),
      .\csr.lane_locked           (csr.lane_locked),
      .\csr.menu_pending          (csr.menu_pending),
      .\csr.menu_first_xid        (csr.menu_first_xid),
      .\csr.rate_done             (csr.rate_done),
      .\csr.spy_frozen            (csr.spy_frozen),
      .\csr.pb_done               (csr.pb_done),
      .\csr.link_flagged          (csr.link_flagged),
      .\csr.model_sbe             (csr.model_sbe),
      .\csr.model_dbe             (csr.model_dbe),
      .\csr.missing               (csr.missing),
      .\csr.xform_flagged         (csr.xform_flagged),
      .\csr.cascade_error         (csr.cascade_error),
      .\mreq.req                  (mreq.req),
      .\mreq.we                   (mreq.we),
      .\mreq.addr                 (mreq.addr),
      .\mreq.wdata                (mreq.wdata),
      .\mreq.ack                  (mreq.ack),
      .\mreq.err                  (mreq.err),
      .\mreq.rdata                (mreq.rdata),
      .\mreq.swap_armed           (mreq.swap_armed),
      .\mreq.swap_draining        (mreq.swap_draining),
      .\mreq.swap_done            (mreq.swap_done),
      .\mreq.shadow_write_refused (mreq.shadow_write_refused),
      .\mreq.swap_cancelled       (mreq.swap_cancelled),
      .\rreq.req                  (rreq.req),
      .\rreq.we                   (rreq.we),
      .\rreq.addr                 (rreq.addr),
      .\rreq.wdata                (rreq.wdata),
      .\rreq.ack                  (rreq.ack),
      .\rreq.err                  (rreq.err),
      .\rreq.rdata                (rreq.rdata)
  );

endmodule
