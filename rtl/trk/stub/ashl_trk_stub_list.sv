// Stub lists of the last four crossings, one copy per crossing in turn
module ashl_trk_stub_list
  import ashl_trk_pkg::*;
#(
    parameter int unsigned LANES = ashl_pkg::NUM_LANES
) (
    input logic clk_i,
    input logic dp_rst_ni,
    input logic write_i,
    input logic clear_i,
    input logic [COPY_W-1:0] copy_i,
    input logic [LANES-1:0] place_i,
    input logic [LANES-1:0][LAYER_W-1:0] layer_i,
    input logic [LANES-1:0][STUB_IDX_W-1:0] slot_i,
    input stub_entry_t [LANES-1:0] entry_i,
    input logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] fill_i,
    input logic [COPY_W-1:0] rd_copy_i,
    output logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] rd_count_o,
    output stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] rd_entry_o
);

  // Entry writes of the beat
  // Every placed stub has its own layer and slot, so at most one lane drives an entry.
  logic [NUM_LAYERS-1:0][LIST_DEPTH-1:0] entry_write;
  stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] entry_data;

  always_comb begin
    logic picked;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      for (int unsigned e = 0; e < LIST_DEPTH; e++) begin
        entry_data[l][e]  = '0;
        entry_write[l][e] = 1'b0;
        for (int unsigned n = 0; n < LANES; n++) begin
          picked = place_i[n] && layer_i[n] == LAYER_W'(l) && slot_i[n] == STUB_IDX_W'(e);
          entry_write[l][e] = entry_write[l][e] || picked;
          entry_data[l][e] = entry_data[l][e] | (picked ? entry_i[n] : '0);
        end
      end
    end
  end

  // Copies
  // The first beat of a crossing clears the entries it does not fill, so that a
  // copy never shows stubs of the crossing it held before.
  logic [NUM_COPIES-1:0][NUM_LAYERS-1:0][LIST_COUNT_W-1:0] count_q;
  stub_entry_t [NUM_COPIES-1:0][NUM_LAYERS-1:0][LIST_DEPTH-1:0] entry_q;

  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_copy
    logic selected;

    assign selected = write_i && copy_i == COPY_W'(c);

    always_ff @(posedge clk_i) begin
      if (!dp_rst_ni) begin
        count_q[c] <= '0;
      end else if (selected) begin
        count_q[c] <= fill_i;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
        for (int unsigned e = 0; e < LIST_DEPTH; e++) begin
          if (selected && (entry_write[l][e] || clear_i)) begin
            entry_q[c][l][e] <= entry_data[l][e];
          end
        end
      end
    end
  end

  assign rd_count_o = count_q[rd_copy_i];
  assign rd_entry_o = entry_q[rd_copy_i];

endmodule
