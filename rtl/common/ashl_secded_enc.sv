// SECDED encoder for model items (extended Hamming, 7 check bits)
module ashl_secded_enc #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [           DATA_W-1:0] data_i,
    output logic [ashl_pkg::CHECK_W-1:0] check_o
);

  // Hamming position of each data bit, skipping powers of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned count;
    int unsigned position;
    count = 0;
    position = 0;
    for (int unsigned p = 3; p < 128; p++) begin
      if ((p & (p - 1)) != 0) begin
        if (count == index) position = p;
        count++;
      end
    end
    return position;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(int unsigned bit_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((data_position(i) >> bit_index) & 1) != 0;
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
