// SECDED decoder, check width set by the data width
module ashl_secded_dec #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = ashl_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               sbe_o,
    output logic               dbe_o
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned LastPosition = ashl_pkg::secded_position(DATA_W - 1);

  logic [CHECK_W-1:0] expected;
  logic [HAMMING_W-1:0] syndrome;
  logic odd;

  ashl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected[HAMMING_W-1:0] ^ check_i[HAMMING_W-1:0];
  assign odd = expected[HAMMING_W] ^ check_i[HAMMING_W] ^ (^syndrome);

  // We count a syndrome past the last data position as a double error, because it
  // names no bit of this width.
  assign sbe_o = odd && (int'(syndrome) <= LastPosition);
  assign dbe_o = (syndrome != '0) && (!odd || (int'(syndrome) > LastPosition));

  for (genvar i = 0; i < DATA_W; i++) begin : g_fix
    localparam logic [HAMMING_W-1:0] Position = HAMMING_W'(ashl_pkg::secded_position(i));
    assign data_o[i] = data_i[i] ^ (odd && (syndrome == Position));
  end

endmodule
