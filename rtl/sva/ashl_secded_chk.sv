// Assertions for the SECDED decoder
module ashl_secded_chk #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = ashl_pkg::secded_check_w(DATA_W)
) (
    input logic [ DATA_W-1:0] data_i,
    input logic [CHECK_W-1:0] check_i,
    input logic [CHECK_W-1:0] expected_i,
    input logic [ DATA_W-1:0] data_o,
    input logic               sbe_o,
    input logic               dbe_o
);

  // Corrected data check bits
  logic        [CHECK_W-1:0] fixed_check;
  int unsigned               distance;

  ashl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_o),
      .check_o(fixed_check)
  );

  assign distance = $countones({fixed_check ^ check_i, data_o ^ data_i});

  // We use deferred immediate assertions because the decoder has no clock.
  always_comb begin
    a_one_verdict : assert final (!(sbe_o && dbe_o));
    if (!sbe_o && !dbe_o) begin
      a_clean_word : assert final (check_i == expected_i && data_o == data_i);
    end
    if (sbe_o) begin
      a_single_fixed : assert final (distance == 1);
    end
    if (dbe_o) begin
      a_double_kept : assert final (data_o == data_i && check_i != expected_i);
    end
  end

endmodule

bind ashl_secded_dec ashl_secded_chk #(
    .DATA_W(DATA_W)
) u_secded_chk (
    .data_i    (data_i),
    .check_i   (check_i),
    .expected_i(expected),
    .data_o    (data_o),
    .sbe_o     (sbe_o),
    .dbe_o     (dbe_o)
);
