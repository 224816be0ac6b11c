// One tree engine. The tree slots of a crossing enter one per cycle and walk
// the level stages, each with its own node memory. A node pair is addressed as
// soon as the compare two levels up is known, so the memory output can be
// corrected and registered before the child select and each level still costs
// one cycle. Leaf values are summed per class.
module ashl_tree_engine
  import ashl_pkg::*;
#(
    localparam int unsigned OFFSET_W = 11
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    dp_rst_ni,
    input  logic                                    file_valid_i,
    input  logic                                    file_beat_i,
    input  logic                                    file_copy_i,
    input  logic                                    file_bank_i,
    input  logic     [  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_a_i,
    input  logic     [  FEAT_UNITS-1:0][FEAT_W-1:0] file_lane_b_i,
    input  logic     [NUM_FEATURES-1:0]             file_wr_i,
    input  logic     [NUM_FEATURES-1:0]             file_sel_b_i,
    input  logic     [NUM_FEATURES-1:0]             file_zero_i,
    output windows_t [             1:0]             windows_o,
    input  logic                                    load_wr_i,
    input  logic                                    load_rd_i,
    input  logic                                    load_bank_i,
    input  logic     [    OFFSET_W-1:0]             load_offset_i,
    input  logic     [      PAIR_W-1:0]             load_wdata_i,
    input  logic     [     CHECK_W-1:0]             load_wcheck_i,
    output logic     [      PAIR_W-1:0]             load_rdata_o,
    output logic     [     CHECK_W-1:0]             load_rcheck_o,
    output logic                                    sum_valid_o,
    output logic     [ NUM_CLASSES-1:0][ESUM_W-1:0] sum_o,
    output logic                                    sum_sbe_o,
    output logic                                    sum_dbe_o
);

  localparam int unsigned SLOTS = TREES_PER_ENGINE;
  localparam logic [TREE_SLOT_W-1:0] LAST_SLOT = TREE_SLOT_W'(SLOTS - 1);
  localparam int unsigned STAGES = TREE_DEPTH + 1;
  localparam int unsigned L1_DEPTH = SLOTS;
  localparam int unsigned L2_DEPTH = 2 * SLOTS;
  localparam int unsigned L3_DEPTH = 4 * SLOTS;
  localparam int unsigned L4_DEPTH = 8 * SLOTS;
  localparam int unsigned L5_DEPTH = 16 * SLOTS;
  localparam int unsigned LEAF_HALF_DEPTH = 16 * SLOTS;

  typedef logic [PAIR_CW_W-1:0] pair_word_t;
  typedef logic [WORD_CW_W-1:0] item_word_t;

  function automatic node_t pair_element(logic [PAIR_W-1:0] pair, logic element);
    return element ? node_t'(pair[PAIR_W-1:NODE_W]) : node_t'(pair[NODE_W-1:0]);
  endfunction

  // Local feature file
  logic [FEAT_W-1:0] file_q[2][NUM_FEATURES];

  ashl_tree_ffile u_ffile (
      .clk_i        (clk_i),
      .file_valid_i (file_valid_i),
      .file_copy_i  (file_copy_i),
      .file_lane_a_i(file_lane_a_i),
      .file_lane_b_i(file_lane_b_i),
      .file_wr_i    (file_wr_i),
      .file_sel_b_i (file_sel_b_i),
      .file_zero_i  (file_zero_i),
      .file_o       (file_q)
  );

  // Load bus and read-back
  logic                      load_wr_q;
  logic                      load_rd_q;
  logic                      load_bank_q;
  logic       [OFFSET_W-1:0] load_offset_q;
  pair_word_t                load_pair_word;
  item_word_t                load_item_word;
  logic                      hit_window;
  logic                      hit_root;
  logic                      hit_l1;
  logic                      hit_l2;
  logic                      hit_l3;
  logic                      hit_l4;
  logic                      hit_l5;
  logic                      hit_leaf_even;
  logic                      hit_leaf_odd;
  item_word_t                window_load_word;
  item_word_t                root_load_word;
  pair_word_t                level_load_word  [1:TREE_DEPTH-1];
  item_word_t                leaf_load_word   [             2];
  logic                      unused_offset;

  ashl_tree_load u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_wr_i    (load_wr_i),
      .load_rd_i    (load_rd_i),
      .load_bank_i  (load_bank_i),
      .load_offset_i(load_offset_i),
      .load_wdata_i (load_wdata_i),
      .load_wcheck_i(load_wcheck_i),
      .load_wr_q    (load_wr_q),
      .load_rd_q    (load_rd_q),
      .load_bank_q  (load_bank_q),
      .load_offset_q(load_offset_q),
      .pair_word_o  (load_pair_word),
      .item_word_o  (load_item_word),
      .hit_window   (hit_window),
      .hit_root     (hit_root),
      .hit_l1       (hit_l1),
      .hit_l2       (hit_l2),
      .hit_l3       (hit_l3),
      .hit_l4       (hit_l4),
      .hit_l5       (hit_l5),
      .hit_leaf_even(hit_leaf_even),
      .hit_leaf_odd (hit_leaf_odd),
      .window_read_i(window_load_word),
      .root_read_i  (root_load_word),
      .level_read_i (level_load_word),
      .leaf_read_i  (leaf_load_word),
      .load_rdata_o (load_rdata_o),
      .load_rcheck_o(load_rcheck_o)
  );

  assign unused_offset = ^load_offset_q[OFFSET_W-1:OFFSET_W-2];

  // Tree issue
  logic                   start;
  logic                   issue_valid;
  logic [TREE_SLOT_W-1:0] issue_slot;
  logic                   issue_bank;
  logic                   issue_copy;
  logic                   issue_busy_q;
  logic [TREE_SLOT_W-1:0] issue_slot_q;
  logic                   issue_bank_q;
  logic                   issue_copy_q;

  assign start = file_valid_i && !file_beat_i;
  assign issue_valid = start || issue_busy_q;
  assign issue_slot = start ? '0 : issue_slot_q;
  assign issue_bank = start ? file_bank_i : issue_bank_q;
  assign issue_copy = start ? file_copy_i : issue_copy_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      issue_busy_q <= 1'b0;
      issue_slot_q <= '0;
      issue_bank_q <= 1'b0;
      issue_copy_q <= 1'b0;
    end else if (issue_valid) begin
      issue_busy_q <= issue_slot != LAST_SLOT;
      issue_slot_q <= issue_slot + 1'b1;
      issue_bank_q <= issue_bank;
      issue_copy_q <= issue_copy;
    end
  end

  // Root and level 1 reads
  // We read level 1 a cycle after the root, so that its pair is corrected in the
  // cycle of the root compare.
  item_word_t                   root_word;
  pair_word_t                   l1_word;
  logic                         decode_valid;
  logic       [TREE_SLOT_W-1:0] decode_slot;
  logic                         decode_bank;
  logic                         decode_copy;

  ashl_tree_ram #(
      .DEPTH(SLOTS),
      .WIDTH(WORD_CW_W)
  ) u_root (
      .clk_i       (clk_i),
      .pipe_en_i   (issue_valid),
      .pipe_bank_i (issue_bank),
      .pipe_addr_i (issue_slot),
      .load_wr_i   (load_wr_q && hit_root),
      .load_rd_i   (load_rd_q && hit_root),
      .load_bank_i (load_bank_q),
      .load_addr_i (load_offset_q[3:0]),
      .load_wdata_i(load_item_word),
      .pipe_rdata_o(root_word),
      .load_rdata_o(root_load_word)
  );

  ashl_tree_ram #(
      .DEPTH(L1_DEPTH),
      .WIDTH(PAIR_CW_W)
  ) u_l1 (
      .clk_i       (clk_i),
      .pipe_en_i   (decode_valid),
      .pipe_bank_i (decode_bank),
      .pipe_addr_i (decode_slot),
      .load_wr_i   (load_wr_q && hit_l1),
      .load_rd_i   (load_rd_q && hit_l1),
      .load_bank_i (load_bank_q),
      .load_addr_i (load_offset_q[3:0]),
      .load_wdata_i(load_pair_word),
      .pipe_rdata_o(l1_word),
      .load_rdata_o(level_load_word[1])
  );

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      decode_valid <= 1'b0;
    end else begin
      decode_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    decode_slot <= issue_slot;
    decode_bank <= issue_bank;
    decode_copy <= issue_copy;
  end

  // Token stages to leaf pick
  logic                    level_valid [      STAGES];
  logic  [TREE_SLOT_W-1:0] level_slot  [      STAGES];
  logic                    level_bank  [      STAGES];
  logic                    level_copy  [      STAGES];
  logic  [    CLASS_W-1:0] level_class [      STAGES];
  logic  [ TREE_DEPTH-1:0] level_path  [      STAGES];
  logic                    level_done  [      STAGES];
  logic  [     LEAF_W-1:0] level_value [      STAGES];
  logic                    level_sbe   [      STAGES];
  logic                    level_dbe   [      STAGES];

  // Corrected pairs
  logic  [     PAIR_W-1:0] level_pair  [1:TREE_DEPTH];
  logic                    pair_sbe    [1:TREE_DEPTH];
  logic                    pair_dbe    [1:TREE_DEPTH];

  // Root correction
  logic  [     ITEM_W-1:0] root_data;
  logic                    root_sbe;
  logic                    root_dbe;
  node_t                   root_node_q;
  logic                    root_sbe_q;
  logic                    root_dbe_q;
  logic  [     PAIR_W-1:0] l1_data;
  logic                    l1_sbe;
  logic                    l1_dbe;
  logic                    unused_root;

  ashl_secded_dec #(
      .DATA_W(ITEM_W)
  ) u_root_dec (
      .data_i (root_word[ITEM_W-1:0]),
      .check_i(root_word[WORD_CW_W-1:ITEM_W]),
      .data_o (root_data),
      .sbe_o  (root_sbe),
      .dbe_o  (root_dbe)
  );

  ashl_secded_dec #(
      .DATA_W(PAIR_W)
  ) u_l1_dec (
      .data_i (l1_word[PAIR_W-1:0]),
      .check_i(l1_word[PAIR_CW_W-1:PAIR_W]),
      .data_o (l1_data),
      .sbe_o  (l1_sbe),
      .dbe_o  (l1_dbe)
  );

  assign unused_root = ^root_data[ITEM_W-1:NODE_W+CLASS_W];

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      level_valid[0] <= 1'b0;
    end else begin
      level_valid[0] <= decode_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    level_slot[0]  <= decode_slot;
    level_bank[0]  <= decode_bank;
    level_copy[0]  <= decode_copy;
    level_class[0] <= root_data[NODE_W+:CLASS_W];
    level_path[0]  <= '0;
    level_done[0]  <= 1'b0;
    level_value[0] <= '0;
    level_sbe[0]   <= 1'b0;
    level_dbe[0]   <= 1'b0;
    root_node_q    <= node_t'(root_data[NODE_W-1:0]);
    root_sbe_q     <= root_sbe;
    root_dbe_q     <= root_dbe;
    level_pair[1]  <= l1_data;
    pair_sbe[1]    <= l1_sbe;
    pair_dbe[1]    <= l1_dbe;
  end

  // Level stages
  node_t                  node             [TREE_DEPTH];
  logic  [TREE_DEPTH-1:0] direction;
  logic  [TREE_DEPTH-2:0] read_on;
  logic                   unused_direction;

  assign unused_direction = ^direction[TREE_DEPTH-1:TREE_DEPTH-2];

  for (genvar k = 0; k < TREE_DEPTH; k++) begin : g_level
    logic word_sbe;
    logic word_dbe;

    if (k == 0) begin : g_root
      assign node[k]  = root_node_q;
      assign word_sbe = root_sbe_q;
      assign word_dbe = root_dbe_q;
    end else begin : g_pair
      assign node[k]  = pair_element(level_pair[k], level_path[k][0]);
      assign word_sbe = pair_sbe[k] && !level_done[k];
      assign word_dbe = pair_dbe[k] && !level_done[k];
    end

    if (k < TREE_DEPTH - 1) begin : g_read
      assign read_on[k] = level_valid[k] && !level_done[k];
    end

    ashl_tree_level u_level (
        .clk_i      (clk_i),
        .dp_rst_ni  (dp_rst_ni),
        .file_i     (file_q),
        .node_i     (node[k]),
        .word_sbe_i (word_sbe),
        .word_dbe_i (word_dbe),
        .valid_i    (level_valid[k]),
        .slot_i     (level_slot[k]),
        .bank_i     (level_bank[k]),
        .copy_i     (level_copy[k]),
        .class_i    (level_class[k]),
        .path_i     (level_path[k]),
        .done_i     (level_done[k]),
        .value_i    (level_value[k]),
        .sbe_i      (level_sbe[k]),
        .dbe_i      (level_dbe[k]),
        .direction_o(direction[k]),
        .valid_o    (level_valid[k+1]),
        .slot_o     (level_slot[k+1]),
        .bank_o     (level_bank[k+1]),
        .copy_o     (level_copy[k+1]),
        .class_o    (level_class[k+1]),
        .path_o     (level_path[k+1]),
        .done_o     (level_done[k+1]),
        .value_o    (level_value[k+1]),
        .sbe_o      (level_sbe[k+1]),
        .dbe_o      (level_dbe[k+1])
    );
  end

  // Levels 2 to 5
  pair_word_t level_word[2:TREE_DEPTH-1];

  ashl_tree_ram #(
      .DEPTH(L2_DEPTH),
      .WIDTH(PAIR_CW_W)
  ) u_l2 (
      .clk_i       (clk_i),
      .pipe_en_i   (read_on[0]),
      .pipe_bank_i (level_bank[0]),
      .pipe_addr_i ({level_slot[0], direction[0]}),
      .load_wr_i   (load_wr_q && hit_l2),
      .load_rd_i   (load_rd_q && hit_l2),
      .load_bank_i (load_bank_q),
      .load_addr_i (load_offset_q[4:0]),
      .load_wdata_i(load_pair_word),
      .pipe_rdata_o(level_word[2]),
      .load_rdata_o(level_load_word[2])
  );

  ashl_tree_ram #(
      .DEPTH(L3_DEPTH),
      .WIDTH(PAIR_CW_W)
  ) u_l3 (
      .clk_i       (clk_i),
      .pipe_en_i   (read_on[1]),
      .pipe_bank_i (level_bank[1]),
      .pipe_addr_i ({level_slot[1], level_path[1][0], direction[1]}),
      .load_wr_i   (load_wr_q && hit_l3),
      .load_rd_i   (load_rd_q && hit_l3),
      .load_bank_i (load_bank_q),
      .load_addr_i (load_offset_q[5:0]),
      .load_wdata_i(load_pair_word),
      .pipe_rdata_o(level_word[3]),
      .load_rdata_o(level_load_word[3])
  );

  ashl_tree_ram #(
      .DEPTH(L4_DEPTH),
      .WIDTH(PAIR_CW_W)
  ) u_l4 (
      .clk_i       (clk_i),
      .pipe_en_i   (read_on[2]),
      .pipe_bank_i (level_bank[2]),
      .pipe_addr_i ({level_slot[2], level_path[2][1:0], direction[2]}),
      .load_wr_i   (load_wr_q && hit_l4),
      .load_rd_i   (load_rd_q && hit_l4),
      .load_bank_i (load_bank_q),
      .load_addr_i (load_offset_q[6:0]),
      .load_wdata_i(load_pair_word),
      .pipe_rdata_o(level_word[4]),
      .load_rdata_o(level_load_word[4])
  );

  ashl_tree_ram #(
      .DEPTH(L5_DEPTH),
      .WIDTH(PAIR_CW_W)
  ) u_l5 (
      .clk_i       (clk_i),
      .pipe_en_i   (read_on[3]),
      .pipe_bank_i (level_bank[3]),
      .pipe_addr_i ({level_slot[3], level_path[3][2:0], direction[3]}),
      .load_wr_i   (load_wr_q && hit_l5),
      .load_rd_i   (load_rd_q && hit_l5),
      .load_bank_i (load_bank_q),
      .load_addr_i (load_offset_q[7:0]),
      .load_wdata_i(load_pair_word),
      .pipe_rdata_o(level_word[5]),
      .load_rdata_o(level_load_word[5])
  );

  for (genvar k = 2; k < TREE_DEPTH; k++) begin : g_pair_dec
    logic [PAIR_W-1:0] data;
    logic              sbe;
    logic              dbe;

    ashl_secded_dec #(
        .DATA_W(PAIR_W)
    ) u_dec (
        .data_i (level_word[k][PAIR_W-1:0]),
        .check_i(level_word[k][PAIR_CW_W-1:PAIR_W]),
        .data_o (data),
        .sbe_o  (sbe),
        .dbe_o  (dbe)
    );

    always_ff @(posedge clk_i) begin
      level_pair[k] <= data;
      pair_sbe[k]   <= sbe;
      pair_dbe[k]   <= dbe;
    end
  end

  // Leaf pairs
  // We split the leaf pairs by the last level-4 direction. Both halves are then
  // read with the registered path, and the direction only picks a half.
  item_word_t              leaf_word  [2];
  item_word_t              leaf_pick;
  logic       [ITEM_W-1:0] leaf_data;
  logic                    leaf_sbe;
  logic                    leaf_dbe;
  logic       [ITEM_W-1:0] leaf_q;
  logic                    leaf_sbe_q;
  logic                    leaf_dbe_q;

  for (genvar h = 0; h < 2; h++) begin : g_leaf
    logic hit;

    assign hit = (h == 0) ? hit_leaf_even : hit_leaf_odd;

    ashl_tree_ram #(
        .DEPTH(LEAF_HALF_DEPTH),
        .WIDTH(WORD_CW_W)
    ) u_leaf (
        .clk_i       (clk_i),
        .pipe_en_i   (read_on[4]),
        .pipe_bank_i (level_bank[4]),
        .pipe_addr_i ({level_slot[4], level_path[4][3:0]}),
        .load_wr_i   (load_wr_q && hit),
        .load_rd_i   (load_rd_q && hit),
        .load_bank_i (load_bank_q),
        .load_addr_i (load_offset_q[8:1]),
        .load_wdata_i(load_item_word),
        .pipe_rdata_o(leaf_word[h]),
        .load_rdata_o(leaf_load_word[h])
    );
  end

  assign leaf_pick = leaf_word[level_path[5][0]];

  ashl_secded_dec #(
      .DATA_W(ITEM_W)
  ) u_leaf_dec (
      .data_i (leaf_pick[ITEM_W-1:0]),
      .check_i(leaf_pick[WORD_CW_W-1:ITEM_W]),
      .data_o (leaf_data),
      .sbe_o  (leaf_sbe),
      .dbe_o  (leaf_dbe)
  );

  always_ff @(posedge clk_i) begin
    leaf_q     <= leaf_data;
    leaf_sbe_q <= leaf_sbe;
    leaf_dbe_q <= leaf_dbe;
  end

  // Tree value
  localparam int unsigned VALUE_STAGE = TREE_DEPTH;

  logic                   value_valid;
  logic [TREE_SLOT_W-1:0] value_slot;
  logic                   value_bank;
  logic [    CLASS_W-1:0] value_class;
  logic [     LEAF_W-1:0] value_leaf;
  logic                   value_sbe;
  logic                   value_dbe;
  logic                   leaf_used;

  assign leaf_used = !level_done[VALUE_STAGE];

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      value_valid <= 1'b0;
    end else begin
      value_valid <= level_valid[VALUE_STAGE];
    end
  end

  always_ff @(posedge clk_i) begin
    value_slot  <= level_slot[VALUE_STAGE];
    value_bank  <= level_bank[VALUE_STAGE];
    value_class <= level_class[VALUE_STAGE];
    if (level_done[VALUE_STAGE]) begin
      value_leaf <= level_value[VALUE_STAGE];
    end else begin
      value_leaf <= level_path[VALUE_STAGE][0] ? leaf_q[ITEM_W-1:LEAF_W] : leaf_q[LEAF_W-1:0];
    end
    value_sbe <= level_sbe[VALUE_STAGE] || (leaf_used && leaf_sbe_q);
    value_dbe <= level_dbe[VALUE_STAGE] || (leaf_used && leaf_dbe_q);
  end

  // Window items
  logic window_sbe_q[2];
  logic window_dbe_q[2];

  ashl_tree_window u_window (
      .clk_i      (clk_i),
      .load_wr_i  (load_wr_q && hit_window),
      .load_bank_i(load_bank_q),
      .load_word_i(load_item_word),
      .read_word_o(window_load_word),
      .windows_o  (windows_o),
      .sbe_o      (window_sbe_q),
      .dbe_o      (window_dbe_q)
  );

  // Class sums
  logic                               first;
  logic                               last;
  logic [NUM_CLASSES-1:0][ESUM_W-1:0] sum_q;
  logic [NUM_CLASSES-1:0][ESUM_W-1:0] total;
  logic                               sum_sbe_q;
  logic                               sum_dbe_q;
  logic                               total_sbe;
  logic                               total_dbe;

  assign first = value_slot == '0;
  assign last  = value_slot == LAST_SLOT;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      logic [ESUM_W-1:0] addend;
      addend   = (value_class == CLASS_W'(c)) ? ESUM_W'($signed(value_leaf)) : '0;
      total[c] = (first ? '0 : sum_q[c]) + addend;
    end
  end

  // Count SECDED events only for words the walk used, and count the windows of
  // the bank once per crossing, with the first tree.
  assign total_sbe = (first ? window_sbe_q[value_bank] : sum_sbe_q) || value_sbe;
  assign total_dbe = (first ? window_dbe_q[value_bank] : sum_dbe_q) || value_dbe;

  always_ff @(posedge clk_i) begin
    if (value_valid) begin
      sum_q <= total;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      sum_valid_o <= 1'b0;
      sum_sbe_q   <= 1'b0;
      sum_dbe_q   <= 1'b0;
      sum_sbe_o   <= 1'b0;
      sum_dbe_o   <= 1'b0;
    end else begin
      sum_valid_o <= value_valid && last;
      if (value_valid) begin
        sum_sbe_q <= total_sbe;
        sum_dbe_q <= total_dbe;
      end
      if (value_valid && last) begin
        sum_sbe_o <= total_sbe;
        sum_dbe_o <= total_dbe;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (value_valid && last) begin
      sum_o <= total;
    end
  end

endmodule
