// Load bus port of one tree engine
module ashl_tree_load
  import ashl_pkg::*;
#(
    localparam int unsigned OFFSET_W = 11
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 load_wr_i,
    input  logic                 load_rd_i,
    input  logic                 load_bank_i,
    input  logic [ OFFSET_W-1:0] load_offset_i,
    input  logic [   PAIR_W-1:0] load_wdata_i,
    input  logic [  CHECK_W-1:0] load_wcheck_i,
    output logic                 load_wr_q,
    output logic                 load_rd_q,
    output logic                 load_bank_q,
    output logic [ OFFSET_W-1:0] load_offset_q,
    output logic [PAIR_CW_W-1:0] pair_word_o,
    output logic [WORD_CW_W-1:0] item_word_o,
    output logic                 hit_window,
    output logic                 hit_root,
    output logic                 hit_l1,
    output logic                 hit_l2,
    output logic                 hit_l3,
    output logic                 hit_l4,
    output logic                 hit_l5,
    output logic                 hit_leaf_even,
    output logic                 hit_leaf_odd,
    input  logic [WORD_CW_W-1:0] window_read_i,
    input  logic [WORD_CW_W-1:0] root_read_i,
    input  logic [PAIR_CW_W-1:0] level_read_i [1:TREE_DEPTH-1],
    input  logic [WORD_CW_W-1:0] leaf_read_i  [             2],
    output logic [   PAIR_W-1:0] load_rdata_o,
    output logic [  CHECK_W-1:0] load_rcheck_o
);

  localparam int unsigned SLOTS = TREES_PER_ENGINE;
  localparam int unsigned L1_DEPTH = SLOTS;
  localparam int unsigned L2_DEPTH = 2 * SLOTS;
  localparam int unsigned L3_DEPTH = 4 * SLOTS;
  localparam int unsigned L4_DEPTH = 8 * SLOTS;
  localparam int unsigned L5_DEPTH = 16 * SLOTS;
  localparam int unsigned LEAF_PAIRS = 32 * SLOTS;

  typedef logic [PAIR_CW_W-1:0] pair_word_t;
  typedef logic [WORD_CW_W-1:0] item_word_t;

  logic [ PAIR_W-1:0] load_wdata_q;
  logic [CHECK_W-1:0] load_wcheck_q;
  logic               hit_leaf;

  // Bus registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_wr_q <= 1'b0;
      load_rd_q <= 1'b0;
    end else begin
      load_wr_q <= load_wr_i;
      load_rd_q <= load_rd_i;
    end
  end

  always_ff @(posedge clk_i) begin
    load_bank_q   <= load_bank_i;
    load_offset_q <= load_offset_i;
    load_wdata_q  <= load_wdata_i;
    load_wcheck_q <= load_wcheck_i;
  end

  assign pair_word_o = {load_wcheck_q, load_wdata_q};
  assign item_word_o = {load_wcheck_q, load_wdata_q[ITEM_W-1:0]};

  // Engine item decode
  always_comb begin
    hit_window = load_offset_q == ENG_WINDOWS;
    hit_root = (load_offset_q[10:4] == 7'(ENG_ROOT >> 4)) && (load_offset_q[3:0] < 4'(SLOTS));
    hit_l1 = (load_offset_q[10:5] == 6'(ENG_L1 >> 5)) && (load_offset_q[4:0] < 5'(L1_DEPTH));
    hit_l2 = (load_offset_q[10:6] == 5'(ENG_L2 >> 6)) && (load_offset_q[5:0] < 6'(L2_DEPTH));
    hit_l3 = (load_offset_q[10:7] == 4'(ENG_L3 >> 7)) && (load_offset_q[6:0] < 7'(L3_DEPTH));
    hit_l4 = (load_offset_q[10:8] == 3'(ENG_L4 >> 8)) && (load_offset_q[7:0] < 8'(L4_DEPTH));
    hit_l5 = (load_offset_q[10:9] == 2'(ENG_L5 >> 9)) && (load_offset_q[8:0] < 9'(L5_DEPTH));
    hit_leaf = load_offset_q[10] && (load_offset_q[9:0] < 10'(LEAF_PAIRS));
    hit_leaf_even = hit_leaf && !load_offset_q[0];
    hit_leaf_odd = hit_leaf && load_offset_q[0];
  end

  // Delayed codeword read-back
  typedef enum logic [3:0] {
    READ_NONE,
    READ_WINDOW,
    READ_ROOT,
    READ_L1,
    READ_L2,
    READ_L3,
    READ_L4,
    READ_L5,
    READ_LEAF_EVEN,
    READ_LEAF_ODD
  } read_kind_e;

  read_kind_e read_kind_q;
  pair_word_t read_word;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_kind_q <= READ_NONE;
    end else if (!load_rd_q) begin
      read_kind_q <= READ_NONE;
    end else if (hit_window) begin
      read_kind_q <= READ_WINDOW;
    end else if (hit_root) begin
      read_kind_q <= READ_ROOT;
    end else if (hit_l1) begin
      read_kind_q <= READ_L1;
    end else if (hit_l2) begin
      read_kind_q <= READ_L2;
    end else if (hit_l3) begin
      read_kind_q <= READ_L3;
    end else if (hit_l4) begin
      read_kind_q <= READ_L4;
    end else if (hit_l5) begin
      read_kind_q <= READ_L5;
    end else if (hit_leaf_even) begin
      read_kind_q <= READ_LEAF_EVEN;
    end else if (hit_leaf_odd) begin
      read_kind_q <= READ_LEAF_ODD;
    end else begin
      read_kind_q <= READ_NONE;
    end
  end

  function automatic pair_word_t widen(item_word_t word);
    return {word[WORD_CW_W-1:ITEM_W], (PAIR_W - ITEM_W)'(0), word[ITEM_W-1:0]};
  endfunction

  always_comb begin
    unique case (read_kind_q)
      READ_WINDOW:    read_word = widen(window_read_i);
      READ_ROOT:      read_word = widen(root_read_i);
      READ_L1:        read_word = level_read_i[1];
      READ_L2:        read_word = level_read_i[2];
      READ_L3:        read_word = level_read_i[3];
      READ_L4:        read_word = level_read_i[4];
      READ_L5:        read_word = level_read_i[5];
      READ_LEAF_EVEN: read_word = widen(leaf_read_i[0]);
      READ_LEAF_ODD:  read_word = widen(leaf_read_i[1]);
      default:        read_word = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_rdata_o  <= '0;
      load_rcheck_o <= '0;
    end else begin
      load_rdata_o  <= read_word[PAIR_W-1:0];
      load_rcheck_o <= read_word[PAIR_CW_W-1:PAIR_W];
    end
  end

endmodule
