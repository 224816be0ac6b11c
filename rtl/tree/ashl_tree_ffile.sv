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

  // We keep one register per entry and copy with constant indices, so that
  // elaborating the 24 engines does not build a write decoder per bit.
  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar i = 0; i < NUM_FEATURES; i++) begin : g_entry
      always_ff @(posedge clk_i) begin
        if (file_valid_i && file_wr_i[i] && (file_copy_i == c[0])) begin
          if (file_zero_i[i]) begin
            file_o[c][i] <= '0;
          end else if (file_sel_b_i[i]) begin
            file_o[c][i] <= file_lane_b_i[i%FEAT_UNITS];
          end else begin
            file_o[c][i] <= file_lane_a_i[i%FEAT_UNITS];
          end
        end
      end
    end
  end

endmodule
