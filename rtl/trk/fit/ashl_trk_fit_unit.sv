// One track fitter. A slot enters every cycle, and its seven constant columns
// are read at {set, variant} from the bank of its crossing and corrected. Each
// of the twelve rows is formed as six products, a carry-save sum with the
// offset and one add, then rounded and saturated. The eight residuals are
// squared and summed into the chi-square. A slot takes 11 cycles.
module ashl_trk_fit_unit
  import ashl_trk_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              dp_rst_ni,
    input  slot_t                             slot_i,
    input  logic                              bank_i,
    input  logic                              load_wr_i,
    input  logic                              load_rd_i,
    input  logic                              load_bank_i,
    input  logic  [ashl_pkg::ITEM_ADDR_W-1:0] load_addr_i,
    input  logic  [          LOAD_DATA_W-1:0] load_wdata_i,
    input  logic  [         LOAD_CHECK_W-1:0] load_wcheck_i,
    output logic  [          LOAD_DATA_W-1:0] load_rdata_o,
    output logic  [         LOAD_CHECK_W-1:0] load_rcheck_o,
    output logic                              sbe_o,
    output logic                              dbe_o,
    output fit_t                              fit_o
);

  localparam int unsigned ITEM_ADDR_W = ashl_pkg::ITEM_ADDR_W;
  localparam int unsigned LastStage = 11;
  localparam int unsigned ErrorStage = LastStage - 1;
  localparam int unsigned ColumnW = $clog2(NUM_COLUMNS);
  localparam int unsigned TargetW = 3;
  localparam int unsigned PageLsb = CONST_TARGET_LSB + TargetW;
  localparam int unsigned RowsPerView = NUM_ROWS / 2;
  localparam int unsigned ParamsPerView = NUM_PARAMS / 2;
  localparam int unsigned ResidPerView = NUM_RESID / 2;

  // Widths of the exact row sums. Six products, the offset term and the
  // rounding constant stay below 2^34 in the transverse view (phi is unsigned,
  // so its products take 33 bits) and below 2^29 in the longitudinal view.
  localparam int unsigned TransProductW = COEF_W + PHI_W + 1;
  localparam int unsigned LongProductW = COEF_W + Z_W;
  localparam int unsigned TransAccW = TransProductW + 2;
  localparam int unsigned LongAccW = LongProductW + 2;
  localparam int unsigned RoundW = TransAccW - PARAM_SHIFT;
  localparam int unsigned SquareW = 2 * RESID_W - 1;
  localparam int unsigned ChiSumW = SquareW + 3;
  localparam logic [CHI2_W-1:0] ChiMax = '1;

  typedef logic signed [RoundW-1:0] rounded_t;

  // Slot fields that travel with the fit
  typedef struct packed {
    logic [ROAD_IDX_W-1:0]                 road;
    logic [COMB_IDX_W-1:0]                 comb;
    logic [SET_W-1:0]                      set;
    logic [PATTERN_IDX_W-1:0]              pattern;
    logic [NUM_LAYERS-1:0]                 hits;
    logic [NUM_LAYERS-1:0]                 stub_valid;
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0] stub;
  } label_t;

  function automatic logic [PARAM_W-1:0] saturate_param(rounded_t value);
    logic [RoundW-PARAM_W:0] top;
    top = value[RoundW-1:PARAM_W-1];
    if (top == '0 || top == '1) begin
      return value[PARAM_W-1:0];
    end
    return value[RoundW-1] ? {1'b1, {(PARAM_W - 1) {1'b0}}} : {1'b0, {(PARAM_W - 1) {1'b1}}};
  endfunction

  function automatic logic [RESID_W-1:0] saturate_resid(rounded_t value);
    logic [RoundW-RESID_W:0] top;
    top = value[RoundW-1:RESID_W-1];
    if (top == '0 || top == '1) begin
      return value[RESID_W-1:0];
    end
    return value[RoundW-1] ? {1'b1, {(RESID_W - 1) {1'b0}}} : {1'b0, {(RESID_W - 1) {1'b1}}};
  endfunction

  // Load address decode
  logic [  TargetW-1:0] target;
  logic [VARIANT_W-1:0] item_variant;
  logic [  ColumnW-1:0] item_column;
  logic                 const_item;
  logic                 write_hit;
  logic                 read_hit;

  assign target = load_addr_i[CONST_TARGET_LSB+:TargetW];
  assign item_variant = load_addr_i[ColumnW+:VARIANT_W];
  assign item_column = load_addr_i[ColumnW-1:0];
  assign const_item = (load_addr_i[ITEM_ADDR_W-1:PageLsb] == ITEM_CONST[ITEM_ADDR_W-1:PageLsb])
      && (item_variant < VARIANT_W'(NUM_VARIANTS)) && (item_column < ColumnW'(NUM_COLUMNS));
  assign write_hit = const_item && (target == '0 || target == TargetW'(INDEX + 1));
  assign read_hit = const_item && (target == TargetW'(INDEX + 1) || (INDEX == 0 && target == '0));

  // Load requests, registered once more before the memories
  logic                    load_wr_q;
  logic                    load_rd_q;
  logic                    load_bank_q;
  logic [CONST_ADDR_W-1:0] load_entry_q;
  logic [     ColumnW-1:0] load_column_q;
  logic [ COLUMN_CW_W-1:0] load_word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_wr_q <= 1'b0;
      load_rd_q <= 1'b0;
    end else begin
      load_wr_q <= load_wr_i && write_hit;
      load_rd_q <= load_rd_i && read_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    load_bank_q   <= load_bank_i;
    load_entry_q  <= load_addr_i[ColumnW+:CONST_ADDR_W];
    load_column_q <= item_column;
    load_word_q   <= {load_wcheck_i, load_wdata_i};
  end

  // Stage 1, slot in
  logic   [     LastStage:1]            valid_q;
  label_t                               label_q [1:LastStage];
  logic                                 bank_q;
  logic   [CONST_ADDR_W-1:0]            entry_q;
  logic   [  NUM_LAYERS-1:0][PHI_W-1:0] phi_q   [        1:3];
  logic   [  NUM_LAYERS-1:0][  Z_W-1:0] z_q     [        1:3];

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], slot_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    label_q[1] <= '{
        road: slot_i.road,
        comb: slot_i.comb,
        set: slot_i.set,
        pattern: slot_i.pattern,
        hits: slot_i.hits,
        stub_valid: slot_i.stub_valid,
        stub: slot_i.stub
    };
    for (int s = 2; s <= LastStage; s++) begin
      label_q[s] <= label_q[s-1];
    end
    bank_q  <= bank_i;
    entry_q <= {slot_i.set, slot_i.variant};

    // An empty layer contributes a zero coordinate
    for (int c = 0; c < NUM_LAYERS; c++) begin
      phi_q[1][c] <= slot_i.stub_valid[c] ? slot_i.phi[c] : '0;
      z_q[1][c]   <= slot_i.stub_valid[c] ? slot_i.z[c] : '0;
    end
    for (int s = 2; s <= 3; s++) begin
      phi_q[s] <= phi_q[s-1];
      z_q[s]   <= z_q[s-1];
    end
  end

  // Stage 2, constant columns read
  logic [NUM_COLUMNS-1:0][COLUMN_CW_W-1:0] column_word;
  logic [NUM_COLUMNS-1:0][COLUMN_CW_W-1:0] column_read;

  for (genvar c = 0; c < NUM_COLUMNS; c++) begin : g_column
    ashl_tree_ram #(
        .DEPTH(CONST_DEPTH),
        .WIDTH(COLUMN_CW_W)
    ) u_ram (
        .clk_i       (clk_i),
        .pipe_en_i   (valid_q[1]),
        .pipe_bank_i (bank_q),
        .pipe_addr_i (entry_q),
        .load_wr_i   (load_wr_q && (load_column_q == ColumnW'(c))),
        .load_rd_i   (load_rd_q && (load_column_q == ColumnW'(c))),
        .load_bank_i (load_bank_q),
        .load_addr_i (load_entry_q),
        .load_wdata_i(load_word_q),
        .pipe_rdata_o(column_word[c]),
        .load_rdata_o(column_read[c])
    );
  end

  // Read-back of the stored codeword
  logic                   read_pending_q;
  logic [    ColumnW-1:0] read_column_q;
  logic [COLUMN_CW_W-1:0] read_word;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= load_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_column_q <= load_column_q;
  end

  always_comb begin
    read_word = '0;
    for (int c = 0; c < NUM_COLUMNS; c++) begin
      if (read_column_q == ColumnW'(c)) begin
        read_word = column_read[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_rdata_o  <= '0;
      load_rcheck_o <= '0;
    end else if (read_pending_q) begin
      load_rdata_o  <= read_word[COLUMN_DATA_W-1:0];
      load_rcheck_o <= read_word[COLUMN_CW_W-1:COLUMN_DATA_W];
    end else begin
      load_rdata_o  <= '0;
      load_rcheck_o <= '0;
    end
  end

  // Stage 3, correction
  logic [NUM_COLUMNS-1:0][COLUMN_DATA_W-1:0]             column_data;
  logic [NUM_COLUMNS-1:0]                                column_sbe;
  logic [NUM_COLUMNS-1:0]                                column_dbe;
  logic [NUM_COLUMNS-1:0][     NUM_ROWS-1:0][COEF_W-1:0] coef_q;
  logic [    LastStage:3]                                sbe_q;
  logic [    LastStage:3]                                dbe_q;

  for (genvar c = 0; c < NUM_COLUMNS; c++) begin : g_correct
    ashl_secded_dec #(
        .DATA_W(COLUMN_DATA_W)
    ) u_dec (
        .data_i (column_word[c][COLUMN_DATA_W-1:0]),
        .check_i(column_word[c][COLUMN_CW_W-1:COLUMN_DATA_W]),
        .data_o (column_data[c]),
        .sbe_o  (column_sbe[c]),
        .dbe_o  (column_dbe[c])
    );
  end

  always_ff @(posedge clk_i) begin
    coef_q <= column_data;
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      sbe_q <= '0;
      dbe_q <= '0;
    end else begin
      sbe_q <= {sbe_q[LastStage-1:3], valid_q[2] && (column_sbe != '0)};
      dbe_q <= {dbe_q[LastStage-1:3], valid_q[2] && (column_dbe != '0)};
    end
  end

  // Stages 4 to 7, one chain per row
  logic [PARAM_W-1:0] param_value[NUM_PARAMS];
  logic [RESID_W-1:0] resid_value[ NUM_RESID];

  for (genvar k = 0; k < NUM_ROWS; k++) begin : g_row
    localparam bit Transverse = k < RowsPerView;
    localparam int unsigned ViewRow = k % RowsPerView;
    localparam bit IsParam = ViewRow < ParamsPerView;
    localparam int unsigned ProductW = Transverse ? TransProductW : LongProductW;
    localparam int unsigned AccW = Transverse ? TransAccW : LongAccW;
    localparam int unsigned ValueW = IsParam ? PARAM_W : RESID_W;

    logic signed [  ProductW-1:0]           product  [NUM_LAYERS];
    logic signed [  ProductW-1:0]           product_q[NUM_LAYERS];
    logic        [    COEF_W-1:0]           offset_q;
    logic        [NUM_LAYERS+1:0][AccW-1:0] operand;
    logic        [      AccW-1:0]           sum;
    logic        [      AccW-1:0]           carry;
    logic        [      AccW-1:0]           sum_q;
    logic        [      AccW-1:0]           carry_q;
    logic signed [      AccW-1:0]           acc_q;
    rounded_t                               rounded;
    logic        [    ValueW-1:0]           value_q;

    // Products
    for (genvar c = 0; c < NUM_LAYERS; c++) begin : g_product
      logic signed [ProductW-1:0] coef_wide;
      logic signed [ProductW-1:0] coord_wide;

      assign coef_wide = ProductW'($signed(coef_q[c][k]));
      if (Transverse) begin : g_phi
        assign coord_wide = ProductW'($signed({1'b0, phi_q[3][c]}));
      end else begin : g_z
        assign coord_wide = ProductW'($signed(z_q[3][c]));
      end
      assign product[c] = coef_wide * coord_wide;
    end

    always_ff @(posedge clk_i) begin
      product_q <= product;
      offset_q  <= coef_q[NUM_LAYERS][k];
    end

    // Carry-save sum with the offset and the rounding constant
    for (genvar c = 0; c < NUM_LAYERS; c++) begin : g_operand
      assign operand[c] = AccW'(product_q[c]);
    end
    assign operand[NUM_LAYERS]   = AccW'($signed({offset_q, {OFFSET_SHIFT{1'b0}}}));
    assign operand[NUM_LAYERS+1] = AccW'(1 << (PARAM_SHIFT - 1));

    ashl_trk_fit_csa #(
        .WIDTH(AccW)
    ) u_csa (
        .operand_i(operand),
        .sum_o    (sum),
        .carry_o  (carry)
    );

    always_ff @(posedge clk_i) begin
      sum_q   <= sum;
      carry_q <= carry;
    end

    // Final add
    always_ff @(posedge clk_i) begin
      acc_q <= sum_q + carry_q;
    end

    // Round half up and saturate
    assign rounded = rounded_t'(acc_q >>> PARAM_SHIFT);

    if (IsParam) begin : g_param
      always_ff @(posedge clk_i) begin
        value_q <= saturate_param(rounded);
      end
      assign param_value[(k/RowsPerView)*ParamsPerView+ViewRow] = value_q;
    end else begin : g_resid
      always_ff @(posedge clk_i) begin
        value_q <= saturate_resid(rounded);
      end
      assign resid_value[(k/RowsPerView)*ResidPerView+ViewRow-ParamsPerView] = value_q;
    end
  end

  // Stage 8, squares
  logic signed [2*RESID_W-1:0] resid_wide[NUM_RESID];
  logic [NUM_RESID-1:0][SquareW-1:0] square_q;
  logic [NUM_PARAMS-1:0][PARAM_W-1:0] param_q[8:LastStage];

  for (genvar i = 0; i < NUM_RESID; i++) begin : g_square
    assign resid_wide[i] = (2 * RESID_W)'($signed(resid_value[i]));

    always_ff @(posedge clk_i) begin
      square_q[i] <= SquareW'(resid_wide[i] * resid_wide[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PARAMS; p++) begin
      param_q[8][p] <= param_value[p];
    end
    for (int s = 9; s <= LastStage; s++) begin
      param_q[s] <= param_q[s-1];
    end
  end

  // Stage 9, carry-save sum of the squares
  logic [NUM_RESID-1:0][ChiSumW-1:0] chi_operand;
  logic [ChiSumW-1:0] chi_sum;
  logic [ChiSumW-1:0] chi_carry;
  logic [ChiSumW-1:0] chi_sum_q;
  logic [ChiSumW-1:0] chi_carry_q;

  for (genvar i = 0; i < NUM_RESID; i++) begin : g_chi_operand
    assign chi_operand[i] = ChiSumW'(square_q[i]);
  end

  ashl_trk_fit_csa #(
      .WIDTH(ChiSumW)
  ) u_chi_csa (
      .operand_i(chi_operand),
      .sum_o    (chi_sum),
      .carry_o  (chi_carry)
  );

  always_ff @(posedge clk_i) begin
    chi_sum_q   <= chi_sum;
    chi_carry_q <= chi_carry;
  end

  // Stage 10, final add
  logic [ChiSumW-1:0] chi_q;

  always_ff @(posedge clk_i) begin
    chi_q <= chi_sum_q + chi_carry_q;
  end

  // Stage 11, chi-square saturated once
  logic [CHI2_W-1:0] chi2_q;

  always_ff @(posedge clk_i) begin
    chi2_q <= (chi_q > ChiSumW'(ChiMax)) ? ChiMax : chi_q[CHI2_W-1:0];
  end

  // The error marks leave a cycle ahead of the result, so the crossing's flags
  // can be final with its last result.
  assign sbe_o = sbe_q[ErrorStage];
  assign dbe_o = dbe_q[ErrorStage];

  assign fit_o = '{
          valid: valid_q[LastStage],
          dbe: dbe_q[LastStage],
          road: label_q[LastStage].road,
          comb: label_q[LastStage].comb,
          set: label_q[LastStage].set,
          pattern: label_q[LastStage].pattern,
          hits: label_q[LastStage].hits,
          stub_valid: label_q[LastStage].stub_valid,
          stub: label_q[LastStage].stub,
          curv: param_q[LastStage][ROW_CURV],
          phi0: param_q[LastStage][ROW_PHI0],
          cot: param_q[LastStage][ParamsPerView+ROW_COT-RowsPerView],
          z0: param_q[LastStage][ParamsPerView+ROW_Z0-RowsPerView],
          chi2: chi2_q
      };

endmodule
