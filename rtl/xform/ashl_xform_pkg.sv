// Types and stage numbers local to the output transform
package ashl_xform_pkg;
  import ashl_pkg::*;

  // Banked items of the transform
  localparam int unsigned COEF_SETS = 4;
  localparam int unsigned ITEM_COUNT = 3 + COEF_SETS * PADE_TERMS;
  localparam int unsigned IDX_XF_CTRL = 0;
  localparam int unsigned IDX_LOG_SHAPE = 1;
  localparam int unsigned IDX_EXP_SHAPE = 2;
  localparam int unsigned IDX_COEF = 3;
  localparam int unsigned SET_LOG = 0;
  localparam int unsigned SET_EXP = 2;
  localparam logic [COEF_SETS-1:0][ITEM_ADDR_W-1:0] COEF_BASE = {
    ITEM_EXP_DEN, ITEM_EXP_NUM, ITEM_LOG_DEN, ITEM_LOG_NUM
  };
  localparam int unsigned ORDER_W = 3;
  localparam int unsigned CLASS_COUNT_W = 3;
  localparam int unsigned SHAPE_W = 16;

  // Datapath widths
  localparam int unsigned MAGNITUDE_W = SCORE_W + 1;
  localparam int unsigned OFFSET_W = HORNER_S_W;
  localparam int unsigned MAC_STEPS = PADE_TERMS - 1;
  localparam int unsigned DIV_W = COEF_W;
  localparam int unsigned DIV_LAT = 9;
  localparam int unsigned EXP_SUM_W = OUT_W + CLASS_W;

  // First stage per result
  localparam int unsigned ST_MAG = 1;
  localparam int unsigned ST_S = 2;
  localparam int unsigned ST_PADE = ST_S + 2 * MAC_STEPS;
  localparam int unsigned ST_RATIO = ST_PADE + DIV_LAT;
  localparam int unsigned ST_SUM = ST_RATIO + 1;
  localparam int unsigned ST_NORM = ST_SUM + DIV_LAT;
  localparam int unsigned ST_OUT = ST_NORM + 1;

  // Side-buffer slots
  localparam int unsigned CROSSING_SLOTS = 4;
  localparam int unsigned CROSSING_SLOT_W = $clog2(CROSSING_SLOTS);

  typedef logic signed [COEF_W-1:0] coef_t;

  // Decoded settings of one bank
  typedef struct packed {
    logic                              softmax;
    logic [NUM_CLASSES-1:0]            active;
    logic [SHAPE_W-1:0]                range;
    logic signed [SHAPE_W-1:0]         centre;
    logic [PADE_TERMS-1:0][COEF_W-1:0] num;
    logic [PADE_TERMS-1:0][COEF_W-1:0] den;
    logic                              sbe;
    logic                              dbe;
  } xform_model_t;

  // Per-stage crossing control
  typedef struct packed {
    logic                       bank;
    logic                       softmax;
    logic [NUM_CLASSES-1:0]     active;
    logic [NUM_CLASSES-1:0]     negative;
    logic [CROSSING_SLOT_W-1:0] slot;
    logic                       xform;
  } xform_ctrl_t;

  // Fields parked for output
  typedef struct packed {
    crossing_ctx_t                       ctx;
    logic [GEN_W-1:0]                    gen;
    logic [NUM_CLASSES-1:0][SCORE_W-1:0] score;
  } xform_side_t;

endpackage
