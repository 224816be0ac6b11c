// Shared widths, types and constants of Ashland-BDT
package ashl_pkg;

  // Link and frame geometry
  localparam int unsigned NUM_LANES = 16;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned FRAME_WORDS = 11;
  localparam int unsigned WORD_IDX_W = 4;
  localparam int unsigned CTRL_W = 16;
  localparam int unsigned CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam int unsigned SLIP_MAX = 8;
  localparam int unsigned PAYLOAD_W = 48;

  // Object types and slots
  localparam int unsigned NUM_TYPES = 4;
  localparam int unsigned LANES_PER_TYPE = 4;
  localparam int unsigned SLOTS_PER_TYPE = LANES_PER_TYPE * FRAME_WORDS;
  localparam int unsigned SLOT_IDX_W = 6;
  localparam int unsigned TOP_N = 8;
  localparam int unsigned RANK_W = 3;
  localparam int unsigned PT_W = 16;
  localparam int unsigned ETA_W = 12;
  localparam int unsigned PHI_W = 12;
  localparam int unsigned QUALITY_W = 7;
  localparam int unsigned OBJ_W = 1 + PT_W + ETA_W + PHI_W + QUALITY_W;
  localparam int unsigned SUM_W = 22;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned SORT_KEY_W = 1 + PT_W + SLOT_IDX_W;

  // Feature geometry
  localparam int unsigned NUM_FEATURES = 64;
  localparam int unsigned FEAT_IDX_W = 6;
  localparam int unsigned FEAT_W = 16;
  localparam int unsigned FEAT_UNITS = 32;
  localparam int unsigned FEAT_BEATS = NUM_FEATURES / FEAT_UNITS;
  localparam int unsigned RAW_W = 24;
  localparam int unsigned WINDOW_LEN_W = 7;

  // Engines and trees
  localparam int unsigned NUM_ENGINES = 24;
  localparam int unsigned TREES_PER_ENGINE = 11;
  localparam int unsigned NUM_TREES = NUM_ENGINES * TREES_PER_ENGINE;
  localparam int unsigned TREE_SLOT_W = 4;
  localparam int unsigned TREE_DEPTH = 6;
  localparam int unsigned NODE_W = 23;
  localparam int unsigned PAIR_W = 2 * NODE_W;
  localparam int unsigned LEAF_W = 16;
  localparam int unsigned THRESH_W = 16;

  // Scores and transform
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned SCORE_W = 16;
  localparam int unsigned ESUM_W = 20;
  localparam int unsigned XSUM_W = 26;
  localparam int unsigned OUT_W = 16;
  localparam int unsigned COEF_W = 20;
  localparam int unsigned HORNER_S_W = 18;
  localparam int unsigned PADE_TERMS = 7;
  localparam int unsigned ORDER_MIN = 3;
  localparam int unsigned ORDER_MAX = 6;
  localparam int unsigned GEN_W = 16;

  // Trigger menu
  localparam int unsigned NUM_TRIG = 8;
  localparam int unsigned NUM_VETO = 4;
  localparam int unsigned PRESCALE_W = 16;
  localparam int unsigned PRESCALE_ONE = 256;
  localparam int unsigned DEC_WORD_W = 32;
  localparam int unsigned MON_W = 64;
  localparam int unsigned MON_BEATS = 3;
  localparam int unsigned CASC_W = 64;

  // Crossing IDs and slots
  localparam int unsigned XID_W = 12;
  localparam int unsigned FLAG_W = 8;
  localparam int unsigned SLOT_CYCLES = 11;
  localparam int unsigned PHASE_W = 4;

  // Error flags
  localparam int unsigned FLAG_LINK = 0;
  localparam int unsigned FLAG_LOCK = 1;
  localparam int unsigned FLAG_MARKER = 2;
  localparam int unsigned FLAG_MODEL = 3;
  localparam int unsigned FLAG_CASCADE = 4;
  localparam int unsigned FLAG_MISSING = 5;
  localparam int unsigned FLAG_XFORM = 6;

  // Latency budget
  localparam int unsigned LAT_RX = 3;
  localparam int unsigned LAT_SORT = 4;
  localparam int unsigned LAT_FEAT = 5;
  localparam int unsigned LAT_BCAST = 3;
  localparam int unsigned LAT_TREE = 20;
  localparam int unsigned LAT_SCORE = 3;
  localparam int unsigned LAT_XFORM = 34;
  localparam int unsigned LAT_DEC = 2;
  localparam int unsigned LAT_LAT = 2;
  localparam int unsigned L_MIN = LAT_RX + LAT_SORT + LAT_FEAT + LAT_BCAST + LAT_TREE
                                 + LAT_SCORE + LAT_XFORM + LAT_DEC + LAT_LAT;
  localparam int unsigned L_MAX = 176;
  localparam int unsigned LAT_W = 8;
  localparam int unsigned RX_OFFSET_MIN = 8;
  localparam int unsigned RX_OFFSET_MAX = 63;
  localparam int unsigned RX_OFFSET_W = 6;
  localparam int unsigned VETO_BEFORE_LMIN = 3;
  localparam int unsigned SWAP_MIN_AHEAD = 4;
  localparam int unsigned DRAIN_CYCLES = 13 * SLOT_CYCLES;

  // Model items and SECDED
  localparam int unsigned ITEM_ADDR_W = 16;
  localparam int unsigned ITEM_W = 32;
  localparam int unsigned CHECK_W = 7;
  localparam int unsigned WORD_CW_W = ITEM_W + CHECK_W;
  localparam int unsigned PAIR_CW_W = PAIR_W + CHECK_W;
  localparam int unsigned CW_W = PAIR_CW_W;
  localparam int unsigned LOAD_WR_LAT = 4;
  localparam int unsigned LOAD_RD_LAT = 6;

  localparam logic [ITEM_ADDR_W-1:0] ITEM_FEATDEF = 16'h0000;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_OBJ_THRESH = 16'h0080;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_BASE = 16'h0084;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_XF_CTRL = 16'h0088;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_LOG_SHAPE = 16'h0089;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_EXP_SHAPE = 16'h008A;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_GENERATION = 16'h008B;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_LOG_NUM = 16'h0090;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_LOG_DEN = 16'h0098;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_EXP_NUM = 16'h00A0;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_EXP_DEN = 16'h00A8;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_ENGINE_BASE = 16'h1000;
  localparam int unsigned ITEM_ENGINE_STRIDE = 32'h0000_0800;
  localparam logic [10:0] ENG_WINDOWS = 11'h000;
  localparam logic [10:0] ENG_ROOT = 11'h010;
  localparam logic [10:0] ENG_L1 = 11'h020;
  localparam logic [10:0] ENG_L2 = 11'h040;
  localparam logic [10:0] ENG_L3 = 11'h080;
  localparam logic [10:0] ENG_L4 = 11'h100;
  localparam logic [10:0] ENG_L5 = 11'h200;
  localparam logic [10:0] ENG_LEAF = 11'h400;

  // Register map, byte addresses
  localparam int unsigned AXI_ADDR_W = 16;
  localparam int unsigned AXI_DATA_W = 32;
  localparam logic [AXI_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXI_ADDR_W-1:0] REG_CONFIG = 16'h0004;
  localparam logic [AXI_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [AXI_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [AXI_ADDR_W-1:0] REG_RX_OFFSET = 16'h0010;
  localparam logic [AXI_ADDR_W-1:0] REG_LATENCY = 16'h0014;
  localparam logic [AXI_ADDR_W-1:0] REG_LMIN = 16'h0018;
  localparam logic [AXI_ADDR_W-1:0] REG_LANE_ENABLE = 16'h001C;
  localparam logic [AXI_ADDR_W-1:0] REG_LOCK_CFG = 16'h0020;
  localparam logic [AXI_ADDR_W-1:0] REG_LANE_LOCKED = 16'h0024;
  localparam logic [AXI_ADDR_W-1:0] REG_DEFAULT_DECISION = 16'h0028;
  localparam logic [AXI_ADDR_W-1:0] REG_CASCADE_CFG = 16'h002C;
  localparam logic [AXI_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0030;
  localparam logic [AXI_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0034;
  localparam logic [AXI_ADDR_W-1:0] REG_ERR_STICKY = 16'h0038;
  localparam logic [AXI_ADDR_W-1:0] REG_VERSION = 16'h003C;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_ADDR = 16'h0040;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_WDATA_HI = 16'h0044;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_DATA = 16'h0048;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_RDATA_HI = 16'h004C;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_INJECT_LO = 16'h0050;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_INJECT_HI = 16'h0054;
  localparam logic [AXI_ADDR_W-1:0] REG_SWAP_CTRL = 16'h0058;
  localparam logic [AXI_ADDR_W-1:0] REG_SWAP_STATUS = 16'h005C;
  localparam logic [AXI_ADDR_W-1:0] REG_GEN_ACTIVE = 16'h0060;
  localparam logic [AXI_ADDR_W-1:0] REG_SBE_COUNT = 16'h0070;
  localparam logic [AXI_ADDR_W-1:0] REG_DBE_COUNT = 16'h0074;
  localparam logic [AXI_ADDR_W-1:0] REG_MISSING_COUNT = 16'h0078;
  localparam logic [AXI_ADDR_W-1:0] REG_MARKER_ERRORS = 16'h007C;
  localparam logic [AXI_ADDR_W-1:0] REG_CASCADE_ERRORS = 16'h0080;
  localparam logic [AXI_ADDR_W-1:0] REG_LANE_ERR = 16'h0100;
  localparam logic [AXI_ADDR_W-1:0] REG_TRIG = 16'h0200;
  localparam logic [AXI_ADDR_W-1:0] REG_MENU_COMMIT = 16'h0280;
  localparam logic [AXI_ADDR_W-1:0] REG_MENU_STATUS = 16'h0284;

  // Identification values
  localparam logic [31:0] BLOCK_ID = 32'h4153_4244;
  localparam int unsigned VERSION_MAJOR = 1;
  localparam int unsigned VERSION_MINOR = 0;

  // Monitor register pages
  localparam logic [AXI_ADDR_W-1:0] REG_MON_FIRST = 16'h0300;
  localparam logic [AXI_ADDR_W-1:0] REG_MON_LAST = 16'h05FC;
  localparam logic [AXI_ADDR_W-1:0] REG_RATE_PRE = 16'h0300;
  localparam logic [AXI_ADDR_W-1:0] REG_RATE_POST = 16'h0304;
  localparam logic [AXI_ADDR_W-1:0] REG_RATE_PRE_ACCEPT = 16'h0340;
  localparam logic [AXI_ADDR_W-1:0] REG_RATE_POST_ACCEPT = 16'h0344;
  localparam logic [AXI_ADDR_W-1:0] REG_RATE_FLAGGED = 16'h0348;
  localparam logic [AXI_ADDR_W-1:0] REG_RATE_INTERVAL = 16'h0350;
  localparam logic [AXI_ADDR_W-1:0] REG_RATE_STATUS = 16'h0354;
  localparam logic [AXI_ADDR_W-1:0] REG_SPY_CTRL = 16'h0400;
  localparam logic [AXI_ADDR_W-1:0] REG_SPY_TRIG = 16'h0404;
  localparam logic [AXI_ADDR_W-1:0] REG_SPY_POST = 16'h0408;
  localparam logic [AXI_ADDR_W-1:0] REG_SPY_STATUS = 16'h040C;
  localparam logic [AXI_ADDR_W-1:0] REG_SPY_ADDR = 16'h0410;
  localparam logic [AXI_ADDR_W-1:0] REG_SPY_DATA = 16'h0414;
  localparam logic [AXI_ADDR_W-1:0] REG_PB_CTRL = 16'h0500;
  localparam logic [AXI_ADDR_W-1:0] REG_PB_CFG = 16'h0504;
  localparam logic [AXI_ADDR_W-1:0] REG_PB_ADDR = 16'h0508;
  localparam logic [AXI_ADDR_W-1:0] REG_PB_DATA_LO = 16'h050C;
  localparam logic [AXI_ADDR_W-1:0] REG_PB_DATA_HI = 16'h0510;

  // Monitor geometry
  localparam int unsigned RATE_W = 24;
  localparam int unsigned SPY_RECORDS = 16;
  localparam int unsigned SPY_WORDS = 38;
  localparam int unsigned PB_FRAMES = 8;
  localparam int unsigned PB_LANE_WORDS = PB_FRAMES * FRAME_WORDS;

  // Cascade partial scores
  localparam int unsigned CASC_BEATS = 3;
  localparam int unsigned CASC_WAIT_MAX = 15;
  localparam int unsigned CASC_DEADLINE = 39;
  localparam int unsigned L_MIN_CASC_BASE = 78;
  localparam int unsigned CASC_KEEP = 4;
  localparam int unsigned DRAIN_CYCLES_CASC = 15 * SLOT_CYCLES;
  localparam int unsigned CASC_BEAT_LSB = 62;
  localparam int unsigned CASC_FLAGS_LSB = 12;
  localparam int unsigned CASC_GEN_LSB = 20;
  localparam logic [FLAG_W-1:0] CASC_SENT_FLAGS =
      FLAG_W'((1 << FLAG_LINK) | (1 << FLAG_LOCK) | (1 << FLAG_MARKER) | (1 << FLAG_MODEL));

  localparam int unsigned NUM_LANE_ERR_KINDS = 4;
  localparam int unsigned LANE_ERR_CRC = 0;
  localparam int unsigned LANE_ERR_LENGTH = 1;
  localparam int unsigned LANE_ERR_TIMING = 2;
  localparam int unsigned LANE_ERR_XID = 3;
  localparam int unsigned COUNTER_W = 16;

  // Interrupt sources
  localparam int unsigned NUM_IRQ = 14;
  localparam int unsigned IRQ_LINK_ERROR = 0;
  localparam int unsigned IRQ_LOCK_LOST = 1;
  localparam int unsigned IRQ_MARKER_ERROR = 2;
  localparam int unsigned IRQ_MODEL_SBE = 3;
  localparam int unsigned IRQ_MODEL_DBE = 4;
  localparam int unsigned IRQ_SWAP_DONE = 5;
  localparam int unsigned IRQ_MISSING = 6;
  localparam int unsigned IRQ_CASCADE_ERROR = 7;
  localparam int unsigned IRQ_REFUSED = 8;
  localparam int unsigned IRQ_XFORM = 9;
  localparam int unsigned IRQ_SEQ_LOCKED = 10;
  localparam int unsigned IRQ_RATE_DONE = 11;
  localparam int unsigned IRQ_SPY_FROZEN = 12;
  localparam int unsigned IRQ_PB_DONE = 13;

  // Link word payload, valid in the top bit
  typedef struct packed {
    logic                 valid;
    logic [PAYLOAD_W-2:0] fields;
  } payload_t;

  // Link word object slot
  typedef struct packed {
    logic                    valid;
    logic [PT_W-1:0]         pt;
    logic signed [ETA_W-1:0] eta;
    logic signed [PHI_W-1:0] phi;
    logic [QUALITY_W-1:0]    quality;
  } obj_t;

  // Crossing context
  // The flags are final only on the last beat.
  typedef struct packed {
    logic [XID_W-1:0]  xid;
    logic              bank;
    logic [FLAG_W-1:0] flags;
    logic              sbe;
  } crossing_ctx_t;

  // Partial-score word of one crossing
  typedef struct packed {
    logic [XID_W-1:0]                   xid;
    logic [FLAG_W-1:0]                  flags;
    logic [GEN_W-1:0]                   gen;
    logic [NUM_CLASSES-1:0][XSUM_W-1:0] exact_sum;
  } casc_word_t;

  // Stored tree node
  typedef struct packed {
    logic                       leaf;
    logic [FEAT_IDX_W-1:0]      feature;
    logic signed [THRESH_W-1:0] thresh;
  } node_t;

  typedef struct packed {
    logic [WINDOW_LEN_W-1:0] len_b;
    logic [FEAT_IDX_W-1:0]   base_b;
    logic [WINDOW_LEN_W-1:0] len_a;
    logic [FEAT_IDX_W-1:0]   base_a;
  } windows_t;

  // Trigger bit settings
  typedef struct packed {
    logic [NUM_VETO-1:0]   veto_mask;
    logic                  source;
    logic [CLASS_W-1:0]    class_sel;
    logic                  enable;
    logic [15:0]           thresh;
    logic [PRESCALE_W-1:0] prescale;
  } trig_cfg_t;

  // Identification registers as read
  typedef struct packed {
    logic [7:0] lanes;
    logic [7:0] features;
    logic [2:0] classes;
    logic       cascade;
    logic [3:0] trees_per_engine;
    logic [7:0] engines;
  } config_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  major;
    logic [7:0]  minor;
  } version_reg_t;

  // Load bus request word
  typedef struct packed {
    logic                   wr_valid;
    logic                   rd_valid;
    logic                   bank;
    logic [ITEM_ADDR_W-1:0] addr;
    logic [PAIR_W-1:0]      wdata;
    logic [CHECK_W-1:0]     wcheck;
  } load_req_t;

  // Register block configuration
  typedef struct packed {
    logic [RX_OFFSET_W-1:0] rx_offset;
    logic [LAT_W-1:0]       latency;
    logic [NUM_LANES-1:0]   lane_enable;
    logic [7:0]             lock_good;
    logic [7:0]             lock_bad;
    logic [NUM_TRIG-1:0]    default_trig;
    logic                   default_accept;
    logic                   casc_ignore;
    logic [3:0]             casc_wait;
  } cfg_t;

  // Link receiver configuration, fields as in cfg_t
  typedef struct packed {
    logic [RX_OFFSET_W-1:0] rx_offset;
    logic [NUM_LANES-1:0]   lane_enable;
    logic [7:0]             lock_good;
    logic [7:0]             lock_bad;
  } rx_cfg_t;

  // SECDED check width, Hamming bits and overall parity
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned hamming;
    hamming = 0;
    for (int unsigned r = 31; r > 0; r--) begin
      if ((32'd1 << r) >= data_w + r + 1) hamming = r;
    end
    return hamming + 1;
  endfunction

  // SECDED data bit position, the index-th position that is not a power of two
  function automatic int unsigned secded_position(int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned j = 0; j < 32; j++) begin
      if ((32'd1 << j) <= position) position++;
    end
    return position;
  endfunction

  function automatic logic [SORT_KEY_W-1:0] sort_key(obj_t obj, logic [SLOT_IDX_W-1:0] slot);
    return {obj.valid, obj.pt, SLOT_IDX_W'(SLOTS_PER_TYPE - 1) - slot};
  endfunction

endpackage
