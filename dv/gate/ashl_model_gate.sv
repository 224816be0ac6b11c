// Model store netlist behind the RTL ports, for gate-level simulation only
module ashl_model
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    ashl_csr_if.unit csr,
    ashl_model_request_if.store model_request,
    ashl_bank_if.store bank,
    ashl_load_if.store load
);

  // dv/gate/tb_build.sh gives the build the netlist was synthesized for
  if (CASCADE != `ASHL_MODEL_NETLIST_CASCADE) begin : g_build
    $error("ashl_model netlist is synthesized for the other build");
  end

  ashl_model_netlist u_netlist (
      .clk_i                               (clk_i),
      .rst_ni                              (rst_ni),
      .\csr.cfg                            (csr.cfg),
      .\csr.soft_reset                     (csr.soft_reset),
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
      .\bank.seq_locked                    (bank.seq_locked),
      .\bank.slot_start                    (bank.slot_start),
      .\bank.slot_xid                      (bank.slot_xid),
      .\bank.tag                           (bank.tag),
      .\bank.active                        (bank.active),
      .\load.wr_valid                      (load.wr_valid),
      .\load.rd_valid                      (load.rd_valid),
      .\load.bank                          (load.bank),
      .\load.addr                          (load.addr),
      .\load.wdata                         (load.wdata),
      .\load.wcheck                        (load.wcheck),
      .\load.rdata_sort                    (load.rdata_sort),
      .\load.rcheck_sort                   (load.rcheck_sort),
      .\load.rdata_feat                    (load.rdata_feat),
      .\load.rcheck_feat                   (load.rcheck_feat),
      .\load.rdata_tree                    (load.rdata_tree),
      .\load.rcheck_tree                   (load.rcheck_tree),
      .\load.rdata_score                   (load.rdata_score),
      .\load.rcheck_score                  (load.rcheck_score),
      .\load.rdata_xform                   (load.rdata_xform),
      .\load.rcheck_xform                  (load.rcheck_xform),
      .\load.gen_active                    (load.gen_active)
  );

endmodule
