// Rank merge of sorted top-8 lists with the four objects of one word. The
// first cycle compares every pair of candidates and registers the results. In
// the second each candidate counts the candidates ahead of it to get its rank,
// and the ranks are filled by a one-hot AND-OR select.
module ashl_sort_merge
  import ashl_pkg::*;
#(
    parameter int unsigned LISTS = 1
) (
    input logic clk_i,
    input logic capture_i,
    input logic clear_i,
    input obj_t [LISTS-1:0][TOP_N-1:0] list_obj_i,
    input logic [LISTS-1:0][TOP_N-1:0][SLOT_IDX_W-1:0] list_slot_i,
    input obj_t [LANES_PER_TYPE-1:0] new_obj_i,
    input logic [LANES_PER_TYPE-1:0][SLOT_IDX_W-1:0] new_slot_i,
    output obj_t [TOP_N-1:0] top_obj_o,
    output logic [TOP_N-1:0][SLOT_IDX_W-1:0] top_slot_o
);

  localparam int unsigned ListCandidates = LISTS * TOP_N;
  localparam int unsigned Candidates = ListCandidates + LANES_PER_TYPE;
  localparam int unsigned Pairs = Candidates * (Candidates - 1) / 2;
  localparam int unsigned RankW = $clog2(Candidates);

  // Flat pair index
  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    return a * Candidates - a * (a + 1) / 2 + (b - a - 1);
  endfunction

  // Candidates, lists first
  logic clear_q;
  obj_t [LANES_PER_TYPE-1:0] new_obj_q;
  logic [LANES_PER_TYPE-1:0][SLOT_IDX_W-1:0] new_slot_q;

  obj_t [Candidates-1:0] compare_obj;
  logic [Candidates-1:0][SLOT_IDX_W-1:0] compare_slot;
  obj_t [Candidates-1:0] sel_obj;
  logic [Candidates-1:0][SLOT_IDX_W-1:0] sel_slot;

  // Gate a cleared list to empty here and in the second cycle, because both cycles
  // read the lists.
  always_comb begin
    for (int unsigned l = 0; l < LISTS; l++) begin
      for (int unsigned i = 0; i < TOP_N; i++) begin
        compare_obj[l*TOP_N+i] = clear_i ? '0 : list_obj_i[l][i];
        compare_slot[l*TOP_N+i] = clear_i ? '0 : list_slot_i[l][i];
        sel_obj[l*TOP_N+i] = clear_q ? '0 : list_obj_i[l][i];
        sel_slot[l*TOP_N+i] = clear_q ? '0 : list_slot_i[l][i];
      end
    end
    for (int unsigned j = 0; j < LANES_PER_TYPE; j++) begin
      compare_obj[ListCandidates+j] = new_obj_i[j];
      compare_slot[ListCandidates+j] = new_slot_i[j];
      sel_obj[ListCandidates+j] = new_obj_q[j];
      sel_slot[ListCandidates+j] = new_slot_q[j];
    end
  end

  // Pairwise compare
  logic [Pairs-1:0] ahead_d;
  logic [Pairs-1:0] ahead_q;

  for (genvar a = 0; a < Candidates; a++) begin : g_row
    for (genvar b = a + 1; b < Candidates; b++) begin : g_col
      // Known order within a list
      if (a < ListCandidates && b < ListCandidates && (a / TOP_N) == (b / TOP_N)) begin : g_known
        assign ahead_d[pair_index(a, b)] = 1'b1;
      end else begin : g_comparator
        assign ahead_d[pair_index(
            a, b
        )] = sort_key(
            compare_obj[a], compare_slot[a]
        ) > sort_key(
            compare_obj[b], compare_slot[b]
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      ahead_q    <= ahead_d;
      clear_q    <= clear_i;
      new_obj_q  <= new_obj_i;
      new_slot_q <= new_slot_i;
    end
  end

  // Rank count
  logic [Candidates-1:0][RankW-1:0] rank;

  always_comb begin
    for (int unsigned c = 0; c < Candidates; c++) begin
      rank[c] = '0;
      for (int unsigned a = 0; a < c; a++) begin
        rank[c] = rank[c] + RankW'(ahead_q[pair_index(a, c)]);
      end
      for (int unsigned b = c + 1; b < Candidates; b++) begin
        rank[c] = rank[c] + RankW'(!ahead_q[pair_index(c, b)]);
      end
    end
  end

  // One-hot placement
  // Empty candidates can share a rank because they are all zero.
  always_comb begin
    top_obj_o  = '0;
    top_slot_o = '0;
    for (int unsigned r = 0; r < TOP_N; r++) begin
      for (int unsigned c = 0; c < Candidates; c++) begin
        if (rank[c] == RankW'(r)) begin
          top_obj_o[r]  = top_obj_o[r] | sel_obj[c];
          top_slot_o[r] = top_slot_o[r] | sel_slot[c];
        end
      end
    end
  end

endmodule
