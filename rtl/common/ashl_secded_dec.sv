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

  localparam int unsigned LastPosition = ashl_pkg::secded_position(DATA_W - 1);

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

  // We count a syndrome past the last data position as a double error, because it
  // names no bit of this width.
  assign sbe_o = odd && (int'(syndrome) <= LastPosition);
  assign dbe_o = (syndrome != '0) && (!odd || (int'(syndrome) > LastPosition));

  for (genvar i = 0; i < DATA_W; i++) begin : g_fix
    localparam logic [5:0] Position = 6'(ashl_pkg::secded_position(i));
    assign data_o[i] = data_i[i] ^ (odd && (syndrome == Position));
  end

endmodule
