// Log-depth compress network of the pattern matcher. Every valid entry moves
// down by its own shift, one shift bit per level from the lowest. Entries keep
// their order, so no two meet, and the positions left free come out all zero.
module ashl_trk_match_compress #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DATA_W  = 1
) (
    input  logic [ENTRIES-1:0]                      valid_i,
    input  logic [ENTRIES-1:0][$clog2(ENTRIES)-1:0] shift_i,
    input  logic [ENTRIES-1:0][         DATA_W-1:0] data_i,
    output logic [ENTRIES-1:0]                      valid_o,
    output logic [ENTRIES-1:0][         DATA_W-1:0] data_o
);

  localparam int unsigned ShiftW = $clog2(ENTRIES);

  typedef struct packed {
    logic              valid;
    logic [ShiftW-1:0] shift;
    logic [DATA_W-1:0] data;
  } entry_t;

  function automatic entry_t [ENTRIES-1:0] compress_level(entry_t [ENTRIES-1:0] entry,
                                                          int unsigned k);
    entry_t [ENTRIES-1:0] moved;
    for (int unsigned q = 0; q < ENTRIES; q++) begin
      if (entry[q].valid && !entry[q].shift[k]) begin
        moved[q] = entry[q];
      end else if (q + (1 << k) < ENTRIES && entry[q+(1<<k)].valid && entry[q+(1<<k)].shift[k]) begin
        moved[q] = entry[q+(1<<k)];
      end else begin
        moved[q] = '0;
      end
    end
    return moved;
  endfunction

  entry_t [ENTRIES-1:0] entry;

  always_comb begin
    for (int unsigned q = 0; q < ENTRIES; q++) begin
      entry[q].valid = valid_i[q];
      entry[q].shift = shift_i[q];
      entry[q].data  = data_i[q];
    end
    for (int unsigned k = 0; k < ShiftW; k++) begin
      entry = compress_level(entry, k);
    end
  end

  for (genvar q = 0; q < ENTRIES; q++) begin : g_out
    assign valid_o[q] = entry[q].valid;
    assign data_o[q]  = entry[q].data;
  end

endmodule
