// Encoder and two decoders, one codeword with one flipped bit and one with two
module ashl_secded_formal
  import ashl_pkg::*;
#(
    parameter int unsigned DATA_W = ITEM_W
) (
    input logic [DATA_W-1:0] data_i,
    input logic [       7:0] first_i,
    input logic [       7:0] second_i
);

  localparam int unsigned CheckW = secded_check_w(DATA_W);
  localparam int unsigned CodeW = DATA_W + CheckW;

  logic [CheckW-1:0] check;
  logic [ CodeW-1:0] code;
  logic [ CodeW-1:0] one_flip;
  logic [ CodeW-1:0] two_flips;
  logic [DATA_W-1:0] one_data;
  logic              one_sbe;
  logic              one_dbe;
  logic [DATA_W-1:0] two_data;
  logic              two_sbe;
  logic              two_dbe;

  ashl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  assign code      = {check, data_i};
  assign one_flip  = code ^ (CodeW'(1) << first_i);
  assign two_flips = one_flip ^ (CodeW'(1) << second_i);

  ashl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_one (
      .data_i (one_flip[DATA_W-1:0]),
      .check_i(one_flip[CodeW-1:DATA_W]),
      .data_o (one_data),
      .sbe_o  (one_sbe),
      .dbe_o  (one_dbe)
  );

  ashl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_two (
      .data_i (two_flips[DATA_W-1:0]),
      .check_i(two_flips[CodeW-1:DATA_W]),
      .data_o (two_data),
      .sbe_o  (two_sbe),
      .dbe_o  (two_dbe)
  );

  // Any bit of the codeword, data or check
  always_comb begin
    if (first_i < 8'(CodeW)) begin
      assert (one_data == data_i && one_sbe && !one_dbe);
    end
    if (first_i < 8'(CodeW) && second_i < 8'(CodeW) && first_i != second_i) begin
      assert (two_dbe && !two_sbe);
    end
  end

endmodule
