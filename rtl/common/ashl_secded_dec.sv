// SECDED decoder for model items
module ashl_secded_dec #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [           DATA_W-1:0] data_i,
    input  logic [ashl_pkg::CHECK_W-1:0] check_i,
    output logic [           DATA_W-1:0] data_o,
    output logic                         sbe_o,
    output logic                         dbe_o
);

  // Hamming position of each data bit, skipping powers of two
  function automatic int unsigned bit_position(int unsigned index);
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

  localparam int unsigned LastPosition = bit_position(DATA_W - 1);

  logic [ashl_pkg::CHECK_W-1:0] expected;
  logic [5:0] syndrome;
  logic odd;

  ashl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected[5:0] ^ check_i[5:0];
  assign odd = expected[6] ^ check_i[6] ^ (^syndrome);

  // Syndromes past the last data position name no bit of this width
  assign sbe_o = odd && (int'(syndrome) <= LastPosition);
  assign dbe_o = (syndrome != '0) && (!odd || (int'(syndrome) > LastPosition));

  for (genvar i = 0; i < DATA_W; i++) begin : g_fix
    localparam logic [5:0] Position = 6'(bit_position(i));
    assign data_o[i] = data_i[i] ^ (odd && (syndrome == Position));
  end

endmodule
