// One level stage of a tree engine
module ashl_tree_level
  import ashl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    dp_rst_ni,
    input  logic  [     FEAT_W-1:0] file_i     [2][NUM_FEATURES],
    input  node_t                   node_i,
    input  logic                    word_sbe_i,
    input  logic                    word_dbe_i,
    input  logic                    valid_i,
    input  logic  [TREE_SLOT_W-1:0] slot_i,
    input  logic                    bank_i,
    input  logic                    copy_i,
    input  logic  [    CLASS_W-1:0] class_i,
    input  logic  [ TREE_DEPTH-1:0] path_i,
    input  logic                    done_i,
    input  logic  [     LEAF_W-1:0] value_i,
    input  logic                    sbe_i,
    input  logic                    dbe_i,
    output logic                    direction_o,
    output logic                    valid_o,
    output logic  [TREE_SLOT_W-1:0] slot_o,
    output logic                    bank_o,
    output logic                    copy_o,
    output logic  [    CLASS_W-1:0] class_o,
    output logic  [ TREE_DEPTH-1:0] path_o,
    output logic                    done_o,
    output logic  [     LEAF_W-1:0] value_o,
    output logic                    sbe_o,
    output logic                    dbe_o
);

  logic [FEAT_W-1:0] feature;
  logic              unused_path;

  assign unused_path = path_i[TREE_DEPTH-1];

  assign feature = file_i[copy_i][node_i.feature];
  assign direction_o = $signed(feature) >= $signed(node_i.thresh);

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_o  <= slot_i;
    bank_o  <= bank_i;
    copy_o  <= copy_i;
    class_o <= class_i;
    path_o  <= {path_i[TREE_DEPTH-2:0], direction_o};
    // A token that has reached a leaf keeps its value through the stages left.
    done_o  <= done_i || node_i.leaf;
    value_o <= done_i ? value_i : node_i.thresh;
    sbe_o   <= sbe_i || word_sbe_i;
    dbe_o   <= dbe_i || word_dbe_i;
  end

endmodule
