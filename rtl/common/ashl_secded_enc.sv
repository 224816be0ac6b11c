// SECDED encoder for model items (extended Hamming, 7 check bits)
module ashl_secded_enc #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [           DATA_W-1:0] data_i,
    output logic [ashl_pkg::CHECK_W-1:0] check_o
);

  // Hamming check bit mask
  function automatic logic [DATA_W-1:0] check_mask(int unsigned bit_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((ashl_pkg::secded_position(i) >> bit_index) & 1) != 0;
    end
    return mask;
  endfunction

  logic [5:0] hamming;

  for (genvar j = 0; j < 6; j++) begin : g_check
    localparam logic [DATA_W-1:0] Mask = check_mask(j);
    assign hamming[j] = ^(data_i & Mask);
  end

  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
