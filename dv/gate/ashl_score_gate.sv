// Score accumulator netlist behind the RTL ports, for gate-level simulation only
module ashl_score
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic seq_locked_i,
    input logic marker_i,
    input logic [XID_W-1:0] marker_xid_i,
    input logic casc_ignore_i,
    input logic [3:0] casc_wait_i,
    input logic casc_in_valid_i,
    input logic [CASC_W-1:0] casc_in_data_i,
    output logic casc_out_valid_o,
    output logic [CASC_W-1:0] casc_out_data_o,
    ashl_engine_sum_if.snk engine_sums,
    ashl_load_if.score load,
    ashl_score_if.src score
);

  // dv/gate/tb_build.sh gives the build the netlist was synthesized for
  if (CASCADE != `ASHL_SCORE_NETLIST_CASCADE) begin : g_build
    $error("ashl_score netlist is synthesized for the other build");
  end

  ashl_score_netlist u_netlist (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .dp_rst_ni              (dp_rst_ni),
      .seq_locked_i           (seq_locked_i),
      .marker_i               (marker_i),
      .marker_xid_i           (marker_xid_i),
      .casc_ignore_i          (casc_ignore_i),
      .casc_wait_i            (casc_wait_i),
      .casc_in_valid_i        (casc_in_valid_i),
      .casc_in_data_i         (casc_in_data_i),
      .casc_out_valid_o       (casc_out_valid_o),
      .casc_out_data_o        (casc_out_data_o),
      .\engine_sums.valid     (engine_sums.valid),
      .\engine_sums.ctx       (engine_sums.ctx),
      .\engine_sums.class_sum (engine_sums.class_sum),
      .\load.request          (load.request),
      .\load.rdata_score      (load.rdata_score),
      .\load.rcheck_score     (load.rcheck_score),
      .\load.gen_active       (load.gen_active),
      .\score.valid           (score.valid),
      .\score.ctx             (score.ctx),
      .\score.gen             (score.gen),
      .\score.score           (score.score),
      .\score.exact_sum       (score.exact_sum)
  );

endmodule
