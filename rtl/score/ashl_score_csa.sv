// Carry-save reduction of a set of terms to a sum and carry pair
module ashl_score_csa #(
    parameter int unsigned TERMS = 24,
    parameter int unsigned WIDTH = 26
) (
    input logic [TERMS-1:0][WIDTH-1:0] term_i,
    output logic [WIDTH-1:0] sum_o,
    output logic [WIDTH-1:0] carry_o
);

  // Terms left after 3:2 levels
  function automatic int unsigned terms_after(int unsigned levels);
    int unsigned count;
    count = TERMS;
    for (int unsigned i = 0; i < levels; i++) begin
      count = 2 * (count / 3) + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (terms_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = terms_after(level);

    logic [Count-1:0][WIDTH-1:0] node;

    if (level == 0) begin : g_load
      assign node = term_i;
    end else begin : g_reduce
      localparam int unsigned Inputs = terms_after(level - 1);
      localparam int unsigned Groups = Inputs / 3;
      localparam int unsigned Rest = Inputs % 3;

      // Full adders
      for (genvar g = 0; g < Groups; g++) begin : g_add
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        logic [WIDTH-2:0] majority;

        assign a = g_level[level-1].node[3*g];
        assign b = g_level[level-1].node[3*g+1];
        assign c = g_level[level-1].node[3*g+2];

        // The carry out of the top bit is dropped because the sum is modulo 2**WIDTH.
        assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0])
            | (b[WIDTH-2:0] & c[WIDTH-2:0]);
        assign node[2*g] = a ^ b ^ c;
        assign node[2*g+1] = {majority, 1'b0};
      end

      // Leftover terms
      for (genvar r = 0; r < Rest; r++) begin : g_pass
        assign node[2*Groups+r] = g_level[level-1].node[3*Groups+r];
      end
    end
  end

  assign sum_o   = g_level[Levels].node[0];
  assign carry_o = g_level[Levels].node[1];

endmodule
