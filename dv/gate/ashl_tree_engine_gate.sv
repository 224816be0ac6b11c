// Tree engine netlist behind the RTL ports, for gate-level simulation only
module ashl_tree_engine
  import ashl_pkg::*;
#(
    localparam int unsigned OFFSET_W = 11
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    dp_rst_ni,
    input  logic                                    file_valid_i,
    input  logic                                    file_beat_i,
    input  logic                                    file_copy_i,
    input  logic                                    file_bank_i,
    input  logic     [  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_a_i,
    input  logic     [  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_b_i,
    input  logic     [NUM_FEATURES-1:0]             file_wr_i,
    input  logic     [NUM_FEATURES-1:0]             file_sel_b_i,
    input  logic     [NUM_FEATURES-1:0]             file_zero_i,
    output windows_t [             1:0]             windows_o,
    input  logic                                    load_wr_i,
    input  logic                                    load_rd_i,
    input  logic                                    load_bank_i,
    input  logic     [    OFFSET_W-1:0]             load_offset_i,
    input  logic     [      PAIR_W-1:0]             load_wdata_i,
    input  logic     [     CHECK_W-1:0]             load_wcheck_i,
    output logic     [      PAIR_W-1:0]             load_rdata_o,
    output logic     [     CHECK_W-1:0]             load_rcheck_o,
    output logic                                    sum_valid_o,
    output logic     [ NUM_CLASSES-1:0][ESUM_W-1:0] sum_o,
    output logic                                    sum_sbe_o,
    output logic                                    sum_dbe_o
);

  ashl_tree_engine_netlist u_netlist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dp_rst_ni    (dp_rst_ni),
      .file_valid_i (file_valid_i),
      .file_beat_i  (file_beat_i),
      .file_copy_i  (file_copy_i),
      .file_bank_i  (file_bank_i),
      .file_lane_a_i(file_lane_a_i),
      .file_lane_b_i(file_lane_b_i),
      .file_wr_i    (file_wr_i),
      .file_sel_b_i (file_sel_b_i),
      .file_zero_i  (file_zero_i),
      .windows_o    (windows_o),
      .load_wr_i    (load_wr_i),
      .load_rd_i    (load_rd_i),
      .load_bank_i  (load_bank_i),
      .load_offset_i(load_offset_i),
      .load_wdata_i (load_wdata_i),
      .load_wcheck_i(load_wcheck_i),
      .load_rdata_o (load_rdata_o),
      .load_rcheck_o(load_rcheck_o),
      .sum_valid_o  (sum_valid_o),
      .sum_o        (sum_o),
      .sum_sbe_o    (sum_sbe_o),
      .sum_dbe_o    (sum_dbe_o)
  );

endmodule
