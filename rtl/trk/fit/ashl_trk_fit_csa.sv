// Carry-save reduction of eight operands to a sum and a carry word
// Every word wraps at WIDTH bits, so the caller picks a WIDTH that holds the
// exact total and adds the two outputs once.
module ashl_trk_fit_csa #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [      7:0][WIDTH-1:0] operand_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  typedef logic [WIDTH-1:0] word_t;

  // 3:2 compressor
  function automatic word_t compress_sum(word_t a, word_t b, word_t c);
    return a ^ b ^ c;
  endfunction

  function automatic word_t compress_carry(word_t a, word_t b, word_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  word_t sum_a;
  word_t carry_a;
  word_t sum_b;
  word_t carry_b;
  word_t sum_c;
  word_t carry_c;
  word_t sum_d;
  word_t carry_d;
  word_t sum_e;
  word_t carry_e;

  // Level 1, eight to six
  assign sum_a   = compress_sum(operand_i[0], operand_i[1], operand_i[2]);
  assign carry_a = compress_carry(operand_i[0], operand_i[1], operand_i[2]);
  assign sum_b   = compress_sum(operand_i[3], operand_i[4], operand_i[5]);
  assign carry_b = compress_carry(operand_i[3], operand_i[4], operand_i[5]);

  // Level 2, six to four
  assign sum_c   = compress_sum(sum_a, carry_a, sum_b);
  assign carry_c = compress_carry(sum_a, carry_a, sum_b);
  assign sum_d   = compress_sum(carry_b, operand_i[6], operand_i[7]);
  assign carry_d = compress_carry(carry_b, operand_i[6], operand_i[7]);

  // Level 3, four to three
  assign sum_e   = compress_sum(sum_c, carry_c, sum_d);
  assign carry_e = compress_carry(sum_c, carry_c, sum_d);

  // Level 4, three to two
  assign sum_o   = compress_sum(sum_e, carry_e, carry_d);
  assign carry_o = compress_carry(sum_e, carry_e, carry_d);

endmodule
