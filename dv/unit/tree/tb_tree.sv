// Unit testbench of the feature broadcast and the tree engine array
`timescale 1ns / 1ps

module tb_tree;
  import ashl_pkg::*;

  parameter int unsigned ENGINES = NUM_ENGINES;

  localparam int unsigned SLOTS = TREES_PER_ENGINE;
  localparam int unsigned OFFSETS = 2048;
  localparam int unsigned LEAF_PAIRS = 32 * SLOTS;
  localparam int unsigned ESUM_LAT = LAT_BCAST + LAT_TREE;

  // Error injection per phase
  typedef enum int {
    ERR_NONE,
    ERR_SINGLE,
    ERR_WINDOW,
    ERR_LEAF,
    ERR_DOUBLE,
    ERR_UNUSED
  } err_mode_e;

  typedef struct packed {
    logic [XID_W-1:0]                                xid;
    logic                                            bank;
    logic [FLAG_W-1:0]                               flags;
    logic                                            sbe;
    logic                                            model_sbe;
    logic                                            model_dbe;
    longint unsigned                                 due;
    logic [ENGINES-1:0][NUM_CLASSES-1:0][ESUM_W-1:0] sums;
  } expect_t;

  typedef struct packed {
    longint unsigned    due;
    logic [PAIR_W-1:0]  data;
    logic [CHECK_W-1:0] check;
  } read_t;

  logic            clk = 1'b0;
  logic            rst_n;
  logic            dp_rst_n;
  longint unsigned cycle = 0;
  int unsigned     passed = 0;
  int unsigned     failed = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  ashl_feat_if feat ();
  ashl_feature_file_if #(.ENGINES(ENGINES)) feature_file ();
  ashl_load_if load ();
  ashl_engine_sum_if sums ();

  ashl_bcast #(
      .ENGINES(ENGINES)
  ) u_bcast (
      .clk_i       (clk),
      .dp_rst_ni   (dp_rst_n),
      .feat        (feat),
      .feature_file(feature_file)
  );

  ashl_tree #(
      .ENGINES(ENGINES)
  ) u_tree (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dp_rst_ni   (dp_rst_n),
      .feature_file(feature_file),
      .load        (load),
      .engine_sums (sums)
  );

  // Shared encoder against ours
  logic [ PAIR_W-1:0] clean_data;
  logic [CHECK_W-1:0] clean_check;
  logic               clean_wide;
  logic [CHECK_W-1:0] enc_item;
  logic [CHECK_W-1:0] enc_pair;

  ashl_secded_enc #(
      .DATA_W(ITEM_W)
  ) u_enc_item (
      .data_i (clean_data[ITEM_W-1:0]),
      .check_o(enc_item)
  );

  ashl_secded_enc #(
      .DATA_W(PAIR_W)
  ) u_enc_pair (
      .data_i (clean_data),
      .check_o(enc_pair)
  );

  always @(posedge clk) begin
    if (load.wr_valid && ((clean_wide ? enc_pair : enc_item) != clean_check)) begin
      failed++;
      $display("[%0d] encoder gives %h, expected %h", cycle, clean_wide ? enc_pair : enc_item,
               clean_check);
    end
  end

  // Reference model
  class tree_model;
    int unsigned position[PAIR_W];

    function new();
      int unsigned count;
      count = 0;
      for (int unsigned p = 3; count < PAIR_W; p++) begin
        if ((p & (p - 1)) != 0) begin
          position[count] = p;
          count++;
        end
      end
    endfunction

    function logic [CHECK_W-1:0] secded_check(logic [PAIR_W-1:0] data, int unsigned width);
      logic [CHECK_W-1:0] check;
      check = '0;
      for (int unsigned i = 0; i < width; i++) begin
        for (int unsigned j = 0; j < 6; j++) begin
          if (((position[i] >> j) & 1) != 0) check[j] ^= data[i];
        end
        check[6] ^= data[i];
      end
      check[6] ^= ^check[5:0];
      return check;
    endfunction

    function void secded_use(input logic [PAIR_W-1:0] data, input logic [CHECK_W-1:0] check,
                             input int unsigned width, output logic [PAIR_W-1:0] fixed,
                             output bit sbe, output bit dbe);
      logic [CHECK_W-1:0] recomputed;
      logic [5:0] syndrome;
      bit odd;
      int named;
      recomputed = secded_check(data, width);
      syndrome = recomputed[5:0] ^ check[5:0];
      odd = ^check;
      for (int unsigned i = 0; i < width; i++) odd ^= data[i];
      named = -1;
      for (int unsigned i = 0; i < width; i++) begin
        if (position[i] == int'(syndrome)) named = i;
      end
      fixed = data;
      sbe   = 1'b0;
      dbe   = 1'b0;
      if (syndrome == 0) begin
        sbe = odd;
      end else if (!odd) begin
        dbe = 1'b1;
      end else if (named >= 0) begin
        fixed[named] = !fixed[named];
        sbe = 1'b1;
      end else if ((syndrome & (syndrome - 1)) == 0) begin
        sbe = 1'b1;
      end else begin
        dbe = 1'b1;
      end
    endfunction

    logic [ PAIR_W-1:0] store_data [2][ENGINES][OFFSETS];
    logic [CHECK_W-1:0] store_check[2][ENGINES][OFFSETS];
    logic [ PAIR_W-1:0] clean_store[2][ENGINES][OFFSETS];

    function int unsigned item_width(int unsigned offset);
      return (offset >= 'h020 && offset < 'h400) ? PAIR_W : ITEM_W;
    endfunction

    function logic [ITEM_ADDR_W-1:0] item_address(int unsigned engine, int unsigned offset);
      return ITEM_ADDR_W'(int'(ITEM_ENGINE_BASE) + engine * ITEM_ENGINE_STRIDE + offset);
    endfunction

    int unsigned leaf_level[TREE_DEPTH+1];

    function void read_item(bit bank, int unsigned engine, int unsigned offset,
                            output logic [PAIR_W-1:0] data, inout bit sbe, inout bit dbe);
      bit word_sbe;
      bit word_dbe;
      secded_use(store_data[bank][engine][offset], store_check[bank][engine][offset], item_width(
                 offset), data, word_sbe, word_dbe);
      sbe |= word_sbe;
      dbe |= word_dbe;
    endfunction

    function void walk_tree(bit bank, int unsigned engine, int unsigned slot,
                            logic [FEAT_W-1:0] file[NUM_FEATURES], output logic [FEAT_W-1:0] value,
                            output int unsigned class_index, inout bit sbe, inout bit dbe);
      logic [PAIR_W-1:0] word;
      node_t node;
      int unsigned n;
      bit direction;
      read_item(bank, engine, 'h010 + slot, word, sbe, dbe);
      class_index = int'(word[NODE_W+:CLASS_W]);
      node = node_t'(word[NODE_W-1:0]);
      n = 0;
      for (int unsigned k = 0; k < TREE_DEPTH; k++) begin
        if (node.leaf) begin
          value = node.thresh;
          leaf_level[k]++;
          return;
        end
        direction = $signed(file[node.feature]) >= $signed(node.thresh);
        if (k + 1 < TREE_DEPTH) begin
          read_item(bank, engine, level_base(k + 1) + (slot << k) + n, word, sbe, dbe);
          node = node_t'(direction ? word[PAIR_W-1:NODE_W] : word[NODE_W-1:0]);
        end else begin
          read_item(bank, engine, 'h400 + slot * 32 + n, word, sbe, dbe);
          value = direction ? word[2*LEAF_W-1:LEAF_W] : word[LEAF_W-1:0];
          leaf_level[TREE_DEPTH]++;
        end
        n = 2 * n + int'(direction);
      end
    endfunction

    function void reference(bit bank, logic [FEAT_W-1:0] features[NUM_FEATURES],
                            inout expect_t expected);
      logic [FEAT_W-1:0] file[NUM_FEATURES];
      logic [PAIR_W-1:0] word;
      int unsigned base_a;
      int unsigned len_a;
      int unsigned base_b;
      int unsigned len_b;
      int sum[NUM_CLASSES];
      logic [FEAT_W-1:0] value;
      int unsigned class_index;
      bit sbe;
      bit dbe;
      sbe = 1'b0;
      dbe = 1'b0;
      for (int unsigned e = 0; e < ENGINES; e++) begin
        read_item(bank, e, 'h000, word, sbe, dbe);
        base_a = int'(word[5:0]);
        len_a  = int'(word[14:8]);
        base_b = int'(word[21:16]);
        len_b  = int'(word[30:24]);
        for (int unsigned i = 0; i < NUM_FEATURES; i++) begin
          if (i < len_a) file[i] = features[(base_a+i)%64];
          else if (i < len_a + len_b) file[i] = features[(base_b+i-len_a)%64];
          else file[i] = '0;
        end
        for (int unsigned c = 0; c < NUM_CLASSES; c++) sum[c] = 0;
        for (int unsigned j = 0; j < SLOTS; j++) begin
          walk_tree(bank, e, j, file, value, class_index, sbe, dbe);
          sum[class_index] += int'($signed(value));
        end
        for (int unsigned c = 0; c < NUM_CLASSES; c++) expected.sums[e][c] = ESUM_W'(sum[c]);
      end
      expected.model_sbe = sbe;
      expected.model_dbe = dbe;
    endfunction
  endclass

  tree_model model = new();

  // Load bus driver
  int unsigned dirty[2][$];

  task automatic load_write(bit bank, int unsigned engine, int unsigned offset,
                            logic [PAIR_W-1:0] data, logic [PAIR_CW_W-1:0] flip);
    int unsigned               width;
    logic        [CHECK_W-1:0] check;
    width = model.item_width(offset);
    check = model.secded_check(data, width);
    @(posedge clk);
    load.wr_valid <= 1'b1;
    load.rd_valid <= 1'b0;
    load.bank     <= bank;
    load.addr     <= model.item_address(engine, offset);
    load.wdata    <= data ^ flip[PAIR_W-1:0];
    load.wcheck   <= check ^ flip[PAIR_CW_W-1:PAIR_W];
    clean_data    <= data;
    clean_check   <= check;
    clean_wide    <= width == PAIR_W;
    model.store_data[bank][engine][offset]  = data ^ flip[PAIR_W-1:0];
    model.store_check[bank][engine][offset] = check ^ flip[PAIR_CW_W-1:PAIR_W];
    model.clean_store[bank][engine][offset] = data;
    if (flip != '0) dirty[bank].push_back(engine * OFFSETS + offset);
  endtask

  // Clean rewrite of injected words
  task automatic clean_bank(bit bank);
    int unsigned words[$];
    words = dirty[bank];
    dirty[bank].delete();
    foreach (words[i]) begin
      load_write(bank, words[i] / OFFSETS, words[i] % OFFSETS,
                 model.clean_store[bank][words[i]/OFFSETS][words[i]%OFFSETS], '0);
    end
  endtask

  read_t read_queue[$];

  task automatic load_read(bit bank, int unsigned engine, int unsigned offset);
    @(posedge clk);
    load.wr_valid <= 1'b0;
    load.rd_valid <= 1'b1;
    load.bank     <= bank;
    load.addr     <= model.item_address(engine, offset);
    read_queue.push_back('{cycle + longint'(LOAD_RD_LAT), model.store_data[bank][engine][offset],
                         model.store_check[bank][engine][offset]});
  endtask

  // An address that no engine holds reads as zero
  task automatic load_read_nothing(logic [ITEM_ADDR_W-1:0] address);
    @(posedge clk);
    load.wr_valid <= 1'b0;
    load.rd_valid <= 1'b1;
    load.bank     <= 1'($urandom);
    load.addr     <= address;
    read_queue.push_back('{cycle + longint'(LOAD_RD_LAT), '0, '0});
  endtask

  task automatic load_idle();
    @(posedge clk);
    load.wr_valid <= 1'b0;
    load.rd_valid <= 1'b0;
  endtask

  // Read-back checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (read_queue.size() > 0 && read_queue[0].due == cycle - 1) begin
        read_t r;
        r = read_queue.pop_front();
        if (load.rdata_tree == r.data && load.rcheck_tree == r.check) begin
          passed++;
        end else begin
          failed++;
          $display("[%0d] read-back %h/%h, expected %h/%h", cycle, load.rdata_tree,
                   load.rcheck_tree, r.data, r.check);
        end
      end else if (load.rdata_tree != '0 || load.rcheck_tree != '0) begin
        failed++;
        $display("[%0d] read-back data outside its cycle", cycle);
      end
    end
  end

  // Random model content
  function automatic logic [FEAT_W-1:0] random_value();
    case ($urandom_range(
        0, 2
    ))
      0: return FEAT_W'($urandom);
      1: return FEAT_W'($signed($urandom_range(0, 1023)) - 512);
      default: return FEAT_W'($signed($urandom_range(0, 16383)) - 8192);
    endcase
  endfunction

  function automatic logic [NODE_W-1:0] random_node(bit leaf);
    node_t node;
    node.leaf = leaf || ($urandom_range(0, 99) < 8);
    node.feature = FEAT_IDX_W'($urandom_range(0, NUM_FEATURES - 1));
    node.thresh = random_value();
    return node;
  endfunction

  function automatic logic [NODE_W-1:0] inner_node();
    node_t node;
    node = random_node(1'b0);
    node.leaf = 1'b0;
    return node;
  endfunction

  function automatic logic [ITEM_W-1:0] random_windows();
    int unsigned base_a;
    int unsigned len_a;
    int unsigned base_b;
    int unsigned len_b;
    base_a = $urandom_range(0, 63);
    base_b = $urandom_range(0, 63);
    case ($urandom_range(
        0, 4
    ))
      0: begin
        len_a = 64;
        len_b = $urandom_range(0, 64);
      end
      1: begin
        len_a = $urandom_range(1, 8);
        len_b = $urandom_range(1, 8);
      end
      2: begin
        len_a  = $urandom_range(16, 64);
        len_b  = $urandom_range(16, 64);
        base_b = (base_a + $urandom_range(0, 8)) % 64;
      end
      3: begin
        len_a = $urandom_range(0, 64);
        len_b = $urandom_range(0, 64 - len_a);
      end
      default: begin
        len_a = 0;
        len_b = $urandom_range(1, 64);
      end
    endcase
    return ITEM_W'((len_b << 24) | (base_b << 16) | (len_a << 8) | base_a);
  endfunction

  function automatic logic [PAIR_W-1:0] random_pair(bit leaf);
    return {random_node(leaf), random_node(leaf)};
  endfunction

  function automatic logic [ITEM_W-1:0] random_leaf_pair();
    return {random_value(), random_value()};
  endfunction

  function automatic logic [ITEM_W-1:0] root_item(int unsigned depth);
    return ITEM_W'({CLASS_W'($urandom_range(0, NUM_CLASSES - 1)), random_node(depth == 0)});
  endfunction

  // Pair offset of level k (1 to 5), and its count
  function automatic int unsigned level_base(int unsigned k);
    return 'h020 << (k - 1);
  endfunction

  // Whole engine
  task automatic load_engine(bit bank, int unsigned engine);
    int unsigned depth[SLOTS];
    load_write(bank, engine, 'h000, PAIR_W'(random_windows()), '0);
    for (int unsigned j = 0; j < SLOTS; j++) begin
      depth[j] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 5) : TREE_DEPTH;
      load_write(bank, engine, 'h010 + j, PAIR_W'(root_item(depth[j])), '0);
    end
    for (int unsigned k = 1; k < TREE_DEPTH; k++) begin
      for (int unsigned i = 0; i < (SLOTS << (k - 1)); i++) begin
        load_write(bank, engine, level_base(k) + i, random_pair(k >= depth[i>>(k-1)]), '0);
      end
    end
    for (int unsigned i = 0; i < LEAF_PAIRS; i++) begin
      load_write(bank, engine, 'h400 + i, PAIR_W'(random_leaf_pair()), '0);
    end
  endtask

  function automatic int unsigned random_offset(int unsigned first_level);
    int unsigned k;
    k = $urandom_range(first_level, TREE_DEPTH);
    if (k == TREE_DEPTH) return 'h400 + $urandom_range(0, LEAF_PAIRS - 1);
    return level_base(k) + $urandom_range(0, (SLOTS << (k - 1)) - 1);
  endfunction

  function automatic logic [PAIR_CW_W-1:0] random_flip(int unsigned offset, int unsigned bits);
    logic [PAIR_CW_W-1:0] flip;
    int unsigned width;
    int unsigned first;
    int unsigned second;
    width = model.item_width(offset);
    first = $urandom_range(0, width + CHECK_W - 1);
    do second = $urandom_range(0, width + CHECK_W - 1); while (second == first);
    flip = '0;
    flip[(first<width)?first : PAIR_W+first-width] = 1'b1;
    if (bits == 2) flip[(second<width)?second : PAIR_W+second-width] = 1'b1;
    return flip;
  endfunction

  // Root and pairs of one slot without leaves above the given level
  task automatic inner_walk(bit bank, int unsigned engine, int unsigned slot, int unsigned levels);
    // All 64 features, so that the walk changes from crossing to crossing
    load_write(bank, engine, 'h000, PAIR_W'((64 << 8) | $urandom_range(0, 63)), '0);
    load_write(bank, engine, 'h010 + slot, PAIR_W'({2'b00, inner_node()}), '0);
    for (int unsigned k = 1; k < levels; k++) begin
      for (int unsigned n = 0; n < (1 << (k - 1)); n++) begin
        load_write(bank, engine, level_base(k) + (slot << (k - 1)) + n, {inner_node(), inner_node()
                   }, '0);
      end
    end
  endtask

  // Partial shadow reload with errors
  task automatic update_engine(bit bank, int unsigned engine, int unsigned error_engine,
                               err_mode_e mode);
    int unsigned offset;
    load_write(bank, engine, 'h000, PAIR_W'(random_windows()), '0);
    for (int unsigned j = 0; j < SLOTS; j++) begin
      load_write(bank, engine, 'h010 + j, PAIR_W'(root_item($urandom_range(0, 8))), '0);
    end
    repeat (30) begin
      offset = random_offset(1);
      load_write(bank, engine, offset,
                 (offset >= 'h400) ? PAIR_W'(random_leaf_pair()) : random_pair(1'b0), '0);
    end
    case (mode)
      ERR_SINGLE: begin
        if (engine == error_engine) begin
          offset = 'h400 + $urandom_range(0, LEAF_PAIRS - 1);
          load_write(bank, engine, offset, model.clean_store[bank][engine][offset], random_flip(
                     offset, 1));
          repeat (2) begin
            offset = random_offset(1);
            load_write(bank, engine, offset, model.clean_store[bank][engine][offset], random_flip(
                       offset, 1));
          end
        end
      end
      ERR_WINDOW: begin
        if (engine == error_engine) begin
          load_write(bank, engine, 'h000, model.clean_store[bank][engine]['h000], random_flip(
                     'h000, 1));
        end
      end
      ERR_LEAF: begin
        // One slot walks to the leaf level and half of its leaf pairs carry an error
        if (engine == error_engine) begin
          int unsigned slot;
          slot = $urandom_range(0, SLOTS - 1);
          inner_walk(bank, engine, slot, TREE_DEPTH);
          for (int unsigned n = 0; n < 32; n += 2) begin
            offset = 'h400 + slot * 32 + n;
            load_write(bank, engine, offset, model.clean_store[bank][engine][offset], random_flip(
                       offset, 1));
          end
        end
      end
      ERR_DOUBLE: begin
        // Half of the level-4 pairs of one slot that always walks past level 3
        if (engine == error_engine) begin
          int unsigned slot;
          slot = $urandom_range(0, SLOTS - 1);
          inner_walk(bank, engine, slot, 4);
          for (int unsigned n = 0; n < 8; n += 2) begin
            offset = level_base(4) + slot * 8 + n;
            load_write(bank, engine, offset, model.clean_store[bank][engine][offset], random_flip(
                       offset, 2));
          end
          offset = random_offset(2);
          load_write(bank, engine, offset, model.clean_store[bank][engine][offset], random_flip(
                     offset, 2));
        end
      end
      ERR_UNUSED: begin
        // A root leaf hides every word below it
        int unsigned slot;
        slot = $urandom_range(0, SLOTS - 1);
        load_write(bank, engine, 'h010 + slot, PAIR_W'(root_item(0)), '0);
        for (int unsigned k = 1; k < TREE_DEPTH; k++) begin
          offset = level_base(k) + (slot << (k - 1));
          load_write(bank, engine, offset, model.clean_store[bank][engine][offset], random_flip(
                     offset, 2));
        end
        offset = 'h400 + slot * 32 + $urandom_range(0, 31);
        load_write(bank, engine, offset, model.clean_store[bank][engine][offset], random_flip(
                   offset, 2));
      end
      default: ;
    endcase
  endtask

  // Crossing driver
  expect_t                 expect_queue            [$];
  logic        [XID_W-1:0] next_xid = '0;
  int unsigned             flagged_crossings = 0;
  int unsigned             corrected_crossings = 0;
  int unsigned             bank_changes = 0;
  bit                      last_bank = 1'b0;

  task automatic run_crossing(bit bank);
    logic [FEAT_W-1:0] features[NUM_FEATURES];
    expect_t expected;
    crossing_ctx_t ctx;
    for (int unsigned f = 0; f < NUM_FEATURES; f++) features[f] = random_value();
    ctx.xid   = next_xid;
    ctx.bank  = bank;
    ctx.flags = ($urandom_range(0, 7) == 0) ? FLAG_W'($urandom) : '0;
    ctx.sbe   = $urandom_range(0, 15) == 0;
    next_xid++;
    expected = '0;
    expected.xid = ctx.xid;
    expected.bank = bank;
    expected.flags = ctx.flags;
    expected.sbe = ctx.sbe;
    model.reference(bank, features, expected);
    if (bank != last_bank) bank_changes++;
    last_bank = bank;

    @(posedge clk);
    feat.valid <= 1'b1;
    feat.beat  <= 1'b0;
    feat.ctx   <= ctx;
    for (int unsigned u = 0; u < FEAT_UNITS; u++) feat.feature[u] <= features[u];
    @(posedge clk);
    feat.beat <= 1'b1;
    for (int unsigned u = 0; u < FEAT_UNITS; u++) feat.feature[u] <= features[FEAT_UNITS+u];
    expected.due = cycle + longint'(ESUM_LAT);
    expect_queue.push_back(expected);
    @(posedge clk);
    feat.valid   <= 1'b0;
    feat.feature <= 'x;
    repeat (SLOT_CYCLES - 3) @(posedge clk);
  endtask

  // Sum checks
  always @(posedge clk) begin
    if (dp_rst_n) begin
      if (sums.valid) begin
        if (expect_queue.size() == 0) begin
          failed++;
          $display("[%0d] sums without a crossing", cycle);
        end else begin
          expect_t x;
          logic [FLAG_W-1:0] flags;
          bit ok;
          x = expect_queue.pop_front();
          flags = x.flags;
          flags[FLAG_MODEL] = flags[FLAG_MODEL] | x.model_dbe;
          ok = (cycle - 1 == x.due) && (sums.ctx.xid == x.xid) && (sums.ctx.bank == x.bank)
              && (sums.ctx.flags == flags);
          if (!x.model_dbe) begin
            ok = ok && (sums.ctx.sbe == (x.sbe || x.model_sbe));
            ok = ok && (sums.class_sum[ENGINES-1:0] == x.sums);
          end
          if (ENGINES < NUM_ENGINES)
            ok = ok && ((sums.class_sum >> (ENGINES * NUM_CLASSES * ESUM_W)) == '0);
          if (x.model_dbe) flagged_crossings++;
          if (x.model_sbe && !x.model_dbe) corrected_crossings++;
          if (ok) begin
            passed++;
          end else begin
            failed++;
            $display("[%0d] crossing %0d: due %0d, flags %h/%h, sbe %b/%b", cycle, x.xid, x.due,
                     sums.ctx.flags, flags, sums.ctx.sbe, x.sbe || x.model_sbe);
            for (int unsigned e = 0; e < ENGINES; e++) begin
              if (sums.class_sum[e] != x.sums[e])
                $display("  engine %0d sums %h, expected %h", e, sums.class_sum[e], x.sums[e]);
            end
          end
        end
      end else if (expect_queue.size() > 0 && cycle - 1 > expect_queue[0].due) begin
        failed++;
        $display("[%0d] crossing %0d missing", cycle, expect_queue[0].xid);
        void'(expect_queue.pop_front());
      end
    end
  end

  // Shadow loads under traffic
  task automatic run_phase(bit traffic_bank, err_mode_e mode);
    bit done;
    int unsigned error_engine;
    done = 1'b0;
    fork
      begin
        // Let the crossings of the shadow bank drain first
        repeat (4 * SLOT_CYCLES) @(posedge clk);
        error_engine = $urandom_range(0, ENGINES - 1);
        clean_bank(!traffic_bank);
        for (int unsigned e = 0; e < ENGINES; e++)
        update_engine(!traffic_bank, e, error_engine, mode);
        repeat (40) load_read(!traffic_bank, $urandom_range(0, ENGINES - 1), random_offset(1));
        load_idle();
        done = 1'b1;
      end
      begin
        while (!done) run_crossing(traffic_bank);
        run_crossing(traffic_bank);
      end
    join
  endtask

  initial begin
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    feat.valid = 1'b0;
    feat.beat = 1'b0;
    feat.ctx = '0;
    feat.feature = '0;
    load.wr_valid = 1'b0;
    load.rd_valid = 1'b0;
    load.bank = 1'b0;
    load.addr = '0;
    load.wdata = '0;
    load.wcheck = '0;
    clean_data = '0;
    clean_check = '0;
    clean_wide = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    dp_rst_n <= 1'b1;

    // Loads and read-back
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned e = 0; e < ENGINES; e++) load_engine(b[0], e);
    end
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned e = 0; e < ENGINES; e++) begin
        load_read(b[0], e, 'h000);
        load_read(b[0], e, 'h010 + $urandom_range(0, SLOTS - 1));
        for (int unsigned k = 1; k <= TREE_DEPTH; k++) begin
          load_read(b[0], e, (k == TREE_DEPTH) ? 'h400 + $urandom_range(0, LEAF_PAIRS - 1
                    ) : level_base(k) + $urandom_range(0, (SLOTS << (k - 1)) - 1));
        end
      end
    end
    load_read_nothing(model.item_address(0, 'h010 + SLOTS));
    load_read_nothing(model.item_address(ENGINES - 1, 'h020 + SLOTS));
    load_read_nothing(model.item_address(ENGINES - 1, 'h400 + LEAF_PAIRS));
    load_read_nothing(model.item_address(0, 'h001));
    load_read_nothing(ITEM_OBJ_THRESH);
    if (ENGINES < NUM_ENGINES) load_read_nothing(model.item_address(NUM_ENGINES - 1, 'h010));
    load_idle();
    repeat (10) @(posedge clk);

    // Crossings of both banks
    repeat (60) run_crossing(1'($urandom));

    run_phase(1'b0, ERR_SINGLE);
    run_phase(1'b1, ERR_DOUBLE);
    run_phase(1'b0, ERR_UNUSED);
    run_phase(1'b1, ERR_WINDOW);
    run_phase(1'b0, ERR_SINGLE);
    run_phase(1'b1, ERR_LEAF);
    run_phase(1'b0, ERR_NONE);
    run_phase(1'b1, ERR_SINGLE);
    repeat (60) run_crossing(1'($urandom));

    // Soft reset under traffic, with a load written during it
    repeat (3) run_crossing(1'b0);
    repeat (5) @(posedge clk);
    dp_rst_n <= 1'b0;
    load_write(1'b1, 0, 'h010, PAIR_W'(root_item(TREE_DEPTH)), '0);
    load_idle();
    repeat (2) @(posedge clk);
    expect_queue.delete();
    dp_rst_n <= 1'b1;
    repeat (20) run_crossing(1'b0);
    load_read(1'b1, 0, 'h010);
    load_idle();
    repeat (20) run_crossing(1'($urandom));

    repeat (ESUM_LAT + 20) @(posedge clk);
    if (expect_queue.size() != 0) begin
      failed++;
      $display("%0d crossings never left", expect_queue.size());
    end

    $display("trees ending at levels 0 to 5: %0d %0d %0d %0d %0d %0d, at the leaf level: %0d",
             model.leaf_level[0], model.leaf_level[1], model.leaf_level[2], model.leaf_level[3],
             model.leaf_level[4], model.leaf_level[5], model.leaf_level[6]);
    $display("crossings flagged MODEL: %0d, with corrected errors only: %0d, bank changes: %0d",
             flagged_crossings, corrected_crossings, bank_changes);
    $display("tree: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tree: failures");
    $finish;
  end

endmodule
