// One feature unit, two features per crossing in consecutive cycles. The
// definition of the next pick is decoded a cycle ahead, so the pick cycle only
// selects the raw value. The raw value is then scaled in two partial products,
// and the last stage rounds, adds the offset and saturates.
module ashl_feat_unit
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic def_en_i,
    input logic def_beat_i,
    input logic def_bank_i,
    input logic [3:0] stage_en_i,
    input obj_t [NUM_TYPES-1:0][TOP_N-1:0] top_i,
    input logic [NUM_TYPES-1:0][SUM_W-1:0] sum_i,
    input logic [NUM_TYPES-1:0][COUNT_W-1:0] count_i,
    input logic [1:0][FEAT_BEATS-1:0][WORD_CW_W-1:0] def_a_i,
    input logic [1:0][FEAT_BEATS-1:0][WORD_CW_W-1:0] def_b_i,
    output logic sbe_o,
    output logic dbe_o,
    output logic [FEAT_W-1:0] feature_o
);

  localparam int unsigned ScaleW = 16;
  localparam int unsigned HalfW = ScaleW / 2;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ProductW = RAW_W + ScaleW;
  localparam int unsigned ClampW = FEAT_W + 2;
  localparam int unsigned ValueW = ClampW + 1;

  localparam logic [1:0] SrcObject = 2'd0;
  localparam logic [1:0] SrcSum = 2'd1;
  localparam logic [1:0] SrcCount = 2'd2;
  localparam logic [1:0] FieldPt = 2'd0;
  localparam logic [1:0] FieldEta = 2'd1;
  localparam logic [1:0] FieldPhi = 2'd2;

  typedef struct packed {
    logic signed [ScaleW-1:0] scale;
    logic [1:0] unused_hi;
    logic [ShiftW-1:0] shift;
    logic [1:0] field;
    logic [RANK_W-1:0] rank;
    logic [1:0] obj_type;
    logic [1:0] source;
  } def_a_t;

  typedef struct packed {
    logic signed [FEAT_W-1:0] empty_value;
    logic signed [FEAT_W-1:0] offset;
  } def_b_t;

  // Definition decode
  logic [WORD_CW_W-1:0] cw_a;
  logic [WORD_CW_W-1:0] cw_b;
  def_a_t def_a;
  def_b_t def_b;
  logic sbe_a;
  logic sbe_b;
  logic dbe_a;
  logic dbe_b;

  assign cw_a = def_a_i[def_bank_i][def_beat_i];
  assign cw_b = def_b_i[def_bank_i][def_beat_i];

  ashl_secded_dec #(
      .DATA_W(ITEM_W)
  ) u_dec_a (
      .data_i (cw_a[ITEM_W-1:0]),
      .check_i(cw_a[WORD_CW_W-1:ITEM_W]),
      .data_o (def_a),
      .sbe_o  (sbe_a),
      .dbe_o  (dbe_a)
  );

  ashl_secded_dec #(
      .DATA_W(ITEM_W)
  ) u_dec_b (
      .data_i (cw_b[ITEM_W-1:0]),
      .check_i(cw_b[WORD_CW_W-1:ITEM_W]),
      .data_o (def_b),
      .sbe_o  (sbe_b),
      .dbe_o  (dbe_b)
  );

  // Definition register
  def_a_t def_a_q;
  def_b_t def_b_q;
  logic   def_sbe_q;
  logic   def_dbe_q;

  always_ff @(posedge clk_i) begin
    if (def_en_i) begin
      def_a_q   <= def_a;
      def_b_q   <= def_b;
      def_sbe_q <= sbe_a || sbe_b;
      def_dbe_q <= dbe_a || dbe_b;
    end
  end

  // Raw value pick
  obj_t picked;
  logic signed [RAW_W-1:0] field_value;
  logic signed [RAW_W-1:0] raw;

  assign picked = top_i[def_a_q.obj_type][def_a_q.rank];

  always_comb begin
    case (def_a_q.field)
      FieldPt:  field_value = RAW_W'(picked.pt);
      FieldEta: field_value = RAW_W'(picked.eta);
      FieldPhi: field_value = RAW_W'(picked.phi);
      default:  field_value = RAW_W'(picked.quality);
    endcase
    case (def_a_q.source)
      SrcObject: raw = field_value;
      SrcSum: raw = RAW_W'(sum_i[def_a_q.obj_type]);
      SrcCount: raw = RAW_W'(count_i[def_a_q.obj_type]);
      default: raw = '0;
    endcase
  end

  logic signed [RAW_W-1:0] raw_q;
  logic signed [ScaleW-1:0] scale_q;
  logic [ShiftW-1:0] pick_shift_q;
  def_b_t pick_def_b_q;
  logic pick_empty_q;

  always_ff @(posedge clk_i) begin
    if (stage_en_i[0]) begin
      raw_q        <= raw;
      scale_q      <= def_a_q.scale;
      pick_shift_q <= def_a_q.shift;
      pick_def_b_q <= def_b_q;
      pick_empty_q <= def_a_q.source == SrcObject && !picked.valid;
      sbe_o        <= def_sbe_q;
      dbe_o        <= def_dbe_q;
    end
  end

  // Partial products
  logic signed [RAW_W+HalfW:0] low_q;
  logic signed [RAW_W+HalfW-1:0] high_q;
  logic [ShiftW-1:0] mult_shift_q;
  def_b_t mult_def_b_q;
  logic mult_empty_q;

  always_ff @(posedge clk_i) begin
    if (stage_en_i[1]) begin
      low_q        <= raw_q * $signed({1'b0, scale_q[HalfW-1:0]});
      high_q       <= raw_q * $signed(scale_q[ScaleW-1:HalfW]);
      mult_shift_q <= pick_shift_q;
      mult_def_b_q <= pick_def_b_q;
      mult_empty_q <= pick_empty_q;
    end
  end

  // Product join
  logic signed [ProductW-1:0] product_q;
  logic [ShiftW-1:0] add_shift_q;
  def_b_t add_def_b_q;
  logic add_empty_q;

  always_ff @(posedge clk_i) begin
    if (stage_en_i[2]) begin
      product_q   <= (ProductW'(high_q) <<< HalfW) + ProductW'(low_q);
      add_shift_q <= mult_shift_q;
      add_def_b_q <= mult_def_b_q;
      add_empty_q <= mult_empty_q;
    end
  end

  // Round, offset and saturate
  // A spare bit below the product catches the last bit shifted out, which is
  // the round-half-up increment and enters the offset add as a carry. We clamp
  // the shifted value to 18 bits first to keep the adder short, because
  // anything beyond that range saturates whatever the offset is.
  logic signed [ProductW:0] shifted_ext;
  logic signed [ProductW-1:0] shifted;
  logic round_up;
  logic in_range;
  logic signed [ClampW-1:0] clamped;
  logic signed [ValueW-1:0] value;
  logic [FEAT_W-1:0] result;

  localparam logic signed [ClampW-1:0] ClampMax = {1'b0, {(ClampW - 1) {1'b1}}};
  localparam logic signed [ClampW-1:0] ClampMin = {1'b1, {(ClampW - 1) {1'b0}}};
  localparam logic [FEAT_W-1:0] FeatMax = {1'b0, {(FEAT_W - 1) {1'b1}}};
  localparam logic [FEAT_W-1:0] FeatMin = {1'b1, {(FEAT_W - 1) {1'b0}}};

  always_comb begin
    shifted_ext = $signed({product_q, 1'b0}) >>> add_shift_q;
    shifted     = shifted_ext[ProductW:1];
    round_up    = shifted_ext[0];
    in_range    = shifted[ProductW-1:ClampW-1] == '0 || shifted[ProductW-1:ClampW-1] == '1;
    if (in_range) clamped = shifted[ClampW-1:0];
    else if (shifted[ProductW-1]) clamped = ClampMin;
    else clamped = ClampMax;
    value = ValueW'(clamped) + ValueW'(add_def_b_q.offset) + ValueW'($signed({1'b0, round_up}));
    if (add_empty_q) result = add_def_b_q.empty_value;
    else if (value[ValueW-1:FEAT_W-1] == '0 || value[ValueW-1:FEAT_W-1] == '1) begin
      result = value[FEAT_W-1:0];
    end else if (value[ValueW-1]) result = FeatMin;
    else result = FeatMax;
  end

  always_ff @(posedge clk_i) begin
    if (stage_en_i[3]) begin
      feature_o <= result;
    end
  end

  logic unused_def_a;
  assign unused_def_a = ^def_a_q.unused_hi;

endmodule
