// Local feature file of one engine, two copies loaded on alternate crossings
module ashl_tree_ffile
  import ashl_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                file_valid_i,
    input  logic                                file_copy_i,
    input  logic [  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_a_i,
    input  logic [  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_b_i,
    input  logic [NUM_FEATURES-1:0]             file_wr_i,
    input  logic [NUM_FEATURES-1:0]             file_sel_b_i,
    input  logic [NUM_FEATURES-1:0]             file_zero_i,
    output logic [      FEAT_W-1:0]             file_o       [2][NUM_FEATURES]
);

  always_ff @(posedge clk_i) begin
    if (file_valid_i) begin
      for (int unsigned i = 0; i < NUM_FEATURES; i++) begin
        if (file_wr_i[i]) begin
          if (file_zero_i[i]) begin
            file_o[file_copy_i][i] <= '0;
          end else if (file_sel_b_i[i]) begin
            file_o[file_copy_i][i] <= file_lane_b_i[i%FEAT_UNITS];
          end else begin
            file_o[file_copy_i][i] <= file_lane_a_i[i%FEAT_UNITS];
          end
        end
      end
    end
  end

endmodule
