// SECDED encoder (extended Hamming), check width set by the data width
module ashl_secded_enc #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = ashl_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  // Hamming check bit mask
  function automatic logic [DATA_W-1:0] check_mask(int unsigned bit_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((ashl_pkg::secded_position(i) >> bit_index) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAMMING_W-1:0] hamming;

  for (genvar j = 0; j < HAMMING_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] Mask = check_mask(j);
    assign hamming[j] = ^(data_i & Mask);
  end

  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
