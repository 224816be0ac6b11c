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
    ashl_model_request_if.regs model_request,
    ashl_reg_request_if.master reg_request,
    output logic dp_rst_no,
    output logic irq_o
);

  // dv/gate/tb_build.sh gives the build the netlist was synthesized for
  if (CASCADE != `ASHL_REGS_NETLIST_CASCADE) begin : g_build
    $error("ashl_regs netlist is synthesized for the other build");
  end

  ashl_regs_netlist u_netlist (
      .clk_i                               (clk_i),
      .rst_ni                              (rst_ni),
      .dp_rst_no                           (dp_rst_no),
      .irq_o                               (irq_o),
      .\axi.awvalid                        (axi.awvalid),
      .\axi.awaddr                         (axi.awaddr),
      .\axi.wvalid                         (axi.wvalid),
      .\axi.wdata                          (axi.wdata),
      .\axi.wstrb                          (axi.wstrb),
      .\axi.bready                         (axi.bready),
      .\axi.arvalid                        (axi.arvalid),
      .\axi.araddr                         (axi.araddr),
      .\axi.rready                         (axi.rready),
      .\axi.awready                        (axi.awready),
      .\axi.wready                         (axi.wready),
      .\axi.bvalid                         (axi.bvalid),
      .\axi.bresp                          (axi.bresp),
      .\axi.arready                        (axi.arready),
      .\axi.rvalid                         (axi.rvalid),
      .\axi.rdata                          (axi.rdata),
      .\axi.rresp                          (axi.rresp),
      .\csr.cfg                            (csr.cfg),
      .\csr.menu                           (csr.menu),
      .\csr.menu_commit                    (csr.menu_commit),
      .\csr.soft_reset                     (csr.soft_reset),
      .\csr.lane_crc                       (csr.lane_crc),
      .\csr.lane_length                    (csr.lane_length),
      .\csr.lane_timing                    (csr.lane_timing),
      .\csr.lane_xid                       (csr.lane_xid),
      .\csr.marker_error                   (csr.marker_error),
      .\csr.lock_lost                      (csr.lock_lost),
      .\csr.seq_locked_event               (csr.seq_locked_event),
      .\csr.seq_locked                     (csr.seq_locked),
      .\csr.lane_locked                    (csr.lane_locked),
      .\csr.menu_pending                   (csr.menu_pending),
      .\csr.menu_first_xid                 (csr.menu_first_xid),
      .\csr.rate_done                      (csr.rate_done),
      .\csr.spy_frozen                     (csr.spy_frozen),
      .\csr.pb_done                        (csr.pb_done),
      .\csr.link_flagged                   (csr.link_flagged),
      .\csr.model_sbe                      (csr.model_sbe),
      .\csr.model_dbe                      (csr.model_dbe),
      .\csr.missing                        (csr.missing),
      .\csr.xform_flagged                  (csr.xform_flagged),
      .\csr.cascade_error                  (csr.cascade_error),
      .\model_request.req                  (model_request.req),
      .\model_request.we                   (model_request.we),
      .\model_request.addr                 (model_request.addr),
      .\model_request.wdata                (model_request.wdata),
      .\model_request.ack                  (model_request.ack),
      .\model_request.err                  (model_request.err),
      .\model_request.rdata                (model_request.rdata),
      .\model_request.swap_armed           (model_request.swap_armed),
      .\model_request.swap_draining        (model_request.swap_draining),
      .\model_request.swap_done            (model_request.swap_done),
      .\model_request.shadow_write_refused (model_request.shadow_write_refused),
      .\model_request.swap_cancelled       (model_request.swap_cancelled),
      .\reg_request.req                    (reg_request.req),
      .\reg_request.we                     (reg_request.we),
      .\reg_request.addr                   (reg_request.addr),
      .\reg_request.wdata                  (reg_request.wdata),
      .\reg_request.ack                    (reg_request.ack),
      .\reg_request.err                    (reg_request.err),
      .\reg_request.rdata                  (reg_request.rdata)
  );

endmodule
