// Shared widths, types and constants of the track trigger
package ashl_trk_pkg;
  import ashl_pkg::NUM_LANES;
  import ashl_pkg::FRAME_WORDS;
  import ashl_pkg::XID_W;
  import ashl_pkg::FLAG_W;
  import ashl_pkg::GEN_W;
  import ashl_pkg::ITEM_ADDR_W;
  import ashl_pkg::AXI_ADDR_W;

  // Stubs
  localparam int unsigned NUM_LAYERS = 6;
  localparam int unsigned LAYER_W = 3;
  localparam int unsigned PHI_W = 16;
  localparam int unsigned Z_W = 12;
  localparam int unsigned MAX_STUBS = NUM_LANES * FRAME_WORDS;
  localparam int unsigned STUB_COUNT_W = 8;

  // Superstrips: 6-bit azimuth bin, 2-bit z bin
  localparam int unsigned PHI_BIN_W = 6;
  localparam int unsigned Z_BIN_W = 2;
  localparam int unsigned SS_W = PHI_BIN_W + Z_BIN_W;
  localparam int unsigned NUM_SS = 1 << SS_W;
  localparam int unsigned NUM_PAIRS = NUM_SS / 2;
  localparam int unsigned WIDE_W = NUM_SS + NUM_PAIRS;
  localparam int unsigned SHIFT_W = 4;

  // Per-layer stub lists
  localparam int unsigned LIST_DEPTH = 32;
  localparam int unsigned STUB_IDX_W = 5;
  localparam int unsigned LIST_COUNT_W = 6;
  localparam int unsigned NUM_COPIES = 4;
  localparam int unsigned COPY_W = 2;

  // Pattern bank
  localparam int unsigned NUM_MATCH_LANES = 128;
  localparam int unsigned MATCH_BEATS = 11;
  localparam int unsigned NUM_PATTERNS = NUM_MATCH_LANES * MATCH_BEATS;
  localparam int unsigned PATTERN_IDX_W = 11;
  localparam int unsigned SET_W = 3;
  localparam int unsigned NUM_SETS = 8;
  localparam int unsigned PATTERN_DATA_W = NUM_LAYERS * (SS_W + 1) + SET_W;
  localparam int unsigned PATTERN_CHECK_W = 7;
  localparam int unsigned PATTERN_CW_W = PATTERN_DATA_W + PATTERN_CHECK_W;
  localparam int unsigned MATCH_MIN_LOW = 5;
  localparam int unsigned MATCH_MIN_HIGH = 6;

  // Roads and combinations
  localparam int unsigned NUM_ROADS = 16;
  localparam int unsigned ROAD_IDX_W = 4;
  localparam int unsigned ROAD_COUNT_W = 5;
  localparam int unsigned STUBS_PER_ROAD_LAYER = 2;
  localparam int unsigned COMBS_PER_ROAD = 4;
  localparam int unsigned COMB_IDX_W = 2;
  localparam int unsigned NUM_SLOTS = 22;
  localparam int unsigned SLOT_IDX_W = 5;
  localparam int unsigned SLOT_COUNT_W = 5;
  localparam int unsigned NUM_VARIANTS = 7;
  localparam int unsigned VARIANT_W = 3;

  // Fit
  localparam int unsigned NUM_FITTERS = 2;
  localparam int unsigned FIT_BEATS = NUM_SLOTS / NUM_FITTERS;
  localparam int unsigned NUM_ROWS = 12;
  localparam int unsigned NUM_COLUMNS = NUM_LAYERS + 1;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COLUMN_DATA_W = NUM_ROWS * COEF_W;
  localparam int unsigned COLUMN_CHECK_W = 9;
  localparam int unsigned COLUMN_CW_W = COLUMN_DATA_W + COLUMN_CHECK_W;
  localparam int unsigned CONST_DEPTH = 64;
  localparam int unsigned CONST_ADDR_W = 6;
  localparam int unsigned OFFSET_SHIFT = 12;
  localparam int unsigned PARAM_SHIFT = 12;
  localparam int unsigned RESID_SHIFT = 12;
  localparam int unsigned PARAM_W = 16;
  localparam int unsigned RESID_W = 12;
  localparam int unsigned CHI2_W = 14;
  localparam int unsigned NUM_PARAMS = 4;
  localparam int unsigned NUM_RESID = 8;
  // Rows: 0 curvature, 1 phi0, 2-5 transverse residuals, 6 cot(theta), 7 z0, 8-11 longitudinal residuals
  localparam int unsigned ROW_CURV = 0;
  localparam int unsigned ROW_PHI0 = 1;
  localparam int unsigned ROW_COT = 6;
  localparam int unsigned ROW_Z0 = 7;

  // Tracks and output frame
  localparam int unsigned NUM_TRACKS = 11;
  localparam int unsigned TRACK_COUNT_W = 4;
  localparam int unsigned TRACK_W = 96;
  localparam int unsigned NUM_OUT_LANES = 2;
  localparam int unsigned PAYLOAD_W = 48;
  localparam int unsigned OUT_LANE_W = 64;
  localparam int unsigned OUT_BUF_DEPTH = 12;
  localparam int unsigned DUP_MIN_LOW = 2;
  localparam int unsigned DUP_MIN_HIGH = 6;

  // Track flags, carried in the 8-bit flag field of the crossing context
  localparam int unsigned FLAG_LINK = 0;
  localparam int unsigned FLAG_LOCK = 1;
  localparam int unsigned FLAG_MARKER = 2;
  localparam int unsigned FLAG_ECC = 3;
  localparam int unsigned FLAG_TRUNC = 4;
  localparam int unsigned FLAG_DEFAULT = 5;
  localparam logic [FLAG_W-1:0] ERROR_MASK_RESET =
      FLAG_W'((1 << FLAG_LINK) | (1 << FLAG_LOCK) | (1 << FLAG_MARKER) | (1 << FLAG_ECC));

  // Truncation causes
  localparam int unsigned NUM_TRUNC = 6;
  localparam int unsigned TRUNC_LIST = 0;
  localparam int unsigned TRUNC_ROADS = 1;
  localparam int unsigned TRUNC_STUBS = 2;
  localparam int unsigned TRUNC_COMBS = 3;
  localparam int unsigned TRUNC_FITS = 4;
  localparam int unsigned TRUNC_TRACKS = 5;

  // Latency budget, cycles after T0 at which each unit's output is presented
  localparam int unsigned LAT_RX = 3;
  localparam int unsigned LAT_STUB = 3;
  localparam int unsigned LAT_MATCH = 18;
  localparam int unsigned LAT_COMB = 5;
  localparam int unsigned LAT_FIT = 21;
  localparam int unsigned LAT_SEL = 6;
  localparam int unsigned LAT_OUT = 3;
  localparam int unsigned AT_RX = LAT_RX;
  localparam int unsigned AT_STUB = AT_RX + LAT_STUB;
  localparam int unsigned AT_MATCH = AT_STUB + LAT_MATCH;
  localparam int unsigned AT_COMB = AT_MATCH + LAT_COMB;
  localparam int unsigned AT_FIT = AT_COMB + LAT_FIT;
  localparam int unsigned AT_SEL = AT_FIT + LAT_SEL;
  localparam int unsigned L_MIN = AT_SEL + LAT_OUT;
  localparam int unsigned L_MAX = 176;
  localparam int unsigned L_RESET = 80;
  localparam int unsigned LAT_W = 8;

  // Bank swap: the old bank is locked until its last crossing has left the selector
  localparam int unsigned SWAP_MIN_AHEAD = 4;
  localparam int unsigned DRAIN_SLOTS = 11;
  localparam int unsigned DRAIN_CYCLES = DRAIN_SLOTS * ashl_pkg::SLOT_CYCLES;

  // Model items
  localparam int unsigned ITEM_W = 32;
  localparam int unsigned ITEM_CHECK_W = 7;
  localparam int unsigned ITEM_CW_W = ITEM_W + ITEM_CHECK_W;
  localparam int unsigned LOAD_DATA_W = COLUMN_DATA_W;
  localparam int unsigned LOAD_CHECK_W = COLUMN_CHECK_W;
  localparam int unsigned LOAD_WR_LAT = 4;
  localparam int unsigned LOAD_RD_LAT = 6;

  localparam logic [ITEM_ADDR_W-1:0] ITEM_PATTERN = 16'h0000;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_PATTERN_COUNT = 16'h0600;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_MATCH_MIN = 16'h0601;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_DUP_MIN = 16'h0602;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_GENERATION = 16'h0603;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_CHI2_CUT = 16'h0608;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_SS_PHI = 16'h0610;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_SS_Z = 16'h0618;
  localparam logic [ITEM_ADDR_W-1:0] ITEM_CONST = 16'h1000;
  localparam int unsigned NUM_SCALARS = 4 + NUM_SETS + 2 * NUM_LAYERS;
  // Constant item address: ITEM_CONST + 512 * target + 64 * set + 8 * variant + column,
  // target 0 writes both fitters, 1 fitter 0, 2 fitter 1
  localparam int unsigned CONST_TARGET_LSB = 9;

  // Register map, byte addresses (receiver and window registers at the BDT core's offsets)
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
  localparam logic [AXI_ADDR_W-1:0] REG_ERROR_MASK = 16'h0028;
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
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_RCHECK = 16'h0064;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_INJECT_CHECK = 16'h0068;
  localparam logic [AXI_ADDR_W-1:0] REG_SBE_COUNT = 16'h0070;
  localparam logic [AXI_ADDR_W-1:0] REG_DBE_COUNT = 16'h0074;
  localparam logic [AXI_ADDR_W-1:0] REG_DEFAULT_COUNT = 16'h0078;
  localparam logic [AXI_ADDR_W-1:0] REG_MARKER_ERRORS = 16'h007C;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_WDATA_EXT = 16'h0080;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_RDATA_EXT = 16'h0090;
  localparam logic [AXI_ADDR_W-1:0] REG_MODEL_INJECT_EXT = 16'h00A0;
  localparam logic [AXI_ADDR_W-1:0] REG_TRUNC_COUNT = 16'h00C0;
  localparam logic [AXI_ADDR_W-1:0] REG_DROP_LAYER = 16'h00D8;
  localparam logic [AXI_ADDR_W-1:0] REG_DROP_RANGE = 16'h00DC;
  localparam logic [AXI_ADDR_W-1:0] REG_LANE_ERR = 16'h0100;
  localparam logic [AXI_ADDR_W-1:0] REG_STAT_INTERVAL = 16'h0200;
  localparam logic [AXI_ADDR_W-1:0] REG_STAT_STATUS = 16'h0204;
  localparam logic [AXI_ADDR_W-1:0] REG_STAT_FIRST = 16'h0210;
  localparam int unsigned NUM_STATS = 7;
  localparam int unsigned STAT_STUBS = 0;
  localparam int unsigned STAT_DROPPED = 1;
  localparam int unsigned STAT_ROADS = 2;
  localparam int unsigned STAT_FITS = 3;
  localparam int unsigned STAT_TRACKS = 4;
  localparam int unsigned STAT_TRUNC = 5;
  localparam int unsigned STAT_DEFAULT = 6;
  localparam int unsigned STAT_W = 32;
  localparam int unsigned INTERVAL_W = 24;

  // Identification values
  localparam logic [31:0] BLOCK_ID = 32'h4153_544B;
  localparam int unsigned VERSION_MAJOR = 0;
  localparam int unsigned VERSION_MINOR = 1;

  // Interrupt sources
  localparam int unsigned NUM_IRQ = 12;
  localparam int unsigned IRQ_LINK_ERROR = 0;
  localparam int unsigned IRQ_LOCK_LOST = 1;
  localparam int unsigned IRQ_MARKER_ERROR = 2;
  localparam int unsigned IRQ_ECC_SBE = 3;
  localparam int unsigned IRQ_ECC_DBE = 4;
  localparam int unsigned IRQ_SWAP_DONE = 5;
  localparam int unsigned IRQ_DEFAULT = 6;
  localparam int unsigned IRQ_TRUNC = 7;
  localparam int unsigned IRQ_REFUSED = 8;
  localparam int unsigned IRQ_SEQ_LOCKED = 10;
  localparam int unsigned IRQ_STAT_DONE = 11;

  // Stub in the 48-bit link word payload
  typedef struct packed {
    logic                    valid;
    logic [LAYER_W-1:0]      layer;
    logic [PHI_W-1:0]        phi;
    logic signed [Z_W-1:0]   z;
    logic [15:0]             reserved;
  } stub_word_t;

  // Stub list entry
  typedef struct packed {
    logic [SS_W-1:0]       ss;
    logic [PHI_W-1:0]      phi;
    logic signed [Z_W-1:0] z;
  } stub_entry_t;

  // Superstrip parameters of one layer
  typedef struct packed {
    logic [SHIFT_W-1:0]    phi_shift;
    logic [PHI_W-1:0]      phi_offset;
    logic [SHIFT_W-1:0]    z_shift;
    logic signed [Z_W-1:0] z_offset;
  } ss_param_t;

  // Decoded pattern word, layer 0 in the low bits
  typedef struct packed {
    logic [SET_W-1:0]                 set;
    logic [NUM_LAYERS-1:0]            dc;
    logic [NUM_LAYERS-1:0][SS_W-1:0]  ss;
  } pattern_t;

  // Per-crossing counts that travel with the crossing to its release
  typedef struct packed {
    logic [STUB_COUNT_W-1:0]  stubs;
    logic [STUB_COUNT_W-1:0]  drop_layer;
    logic [STUB_COUNT_W-1:0]  drop_range;
    logic [STUB_COUNT_W-1:0]  drop_list;
    logic [ROAD_COUNT_W-1:0]  roads;
    logic [SLOT_COUNT_W-1:0]  fits;
  } trk_counts_t;

  // Crossing context of the track path; flags and counts are final on the unit's last beat
  typedef struct packed {
    logic [XID_W-1:0]     xid;
    logic                 bank;
    logic [COPY_W-1:0]    copy;
    logic [FLAG_W-1:0]    flags;
    logic                 sbe;
    logic [NUM_TRUNC-1:0] trunc;
    trk_counts_t          counts;
  } trk_ctx_t;

  // Road list entry
  typedef struct packed {
    logic                     valid;
    logic [PATTERN_IDX_W-1:0] pattern;
    pattern_t                 word;
    logic [NUM_LAYERS-1:0]    hits;
  } road_t;

  // Fit slot
  typedef struct packed {
    logic                                       valid;
    logic [ROAD_IDX_W-1:0]                      road;
    logic [COMB_IDX_W-1:0]                      comb;
    logic [SET_W-1:0]                           set;
    logic [VARIANT_W-1:0]                       variant;
    logic [PATTERN_IDX_W-1:0]                   pattern;
    logic [NUM_LAYERS-1:0]                      hits;
    logic [NUM_LAYERS-1:0]                      stub_valid;
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0]      stub;
    logic [NUM_LAYERS-1:0][PHI_W-1:0]           phi;
    logic [NUM_LAYERS-1:0][Z_W-1:0]             z;
  } slot_t;

  // Fit result
  typedef struct packed {
    logic                                       valid;
    logic                                       dbe;
    logic [ROAD_IDX_W-1:0]                      road;
    logic [COMB_IDX_W-1:0]                      comb;
    logic [SET_W-1:0]                           set;
    logic [PATTERN_IDX_W-1:0]                   pattern;
    logic [NUM_LAYERS-1:0]                      hits;
    logic [NUM_LAYERS-1:0]                      stub_valid;
    logic [NUM_LAYERS-1:0][STUB_IDX_W-1:0]      stub;
    logic signed [PARAM_W-1:0]                  curv;
    logic signed [PARAM_W-1:0]                  phi0;
    logic signed [PARAM_W-1:0]                  cot;
    logic signed [PARAM_W-1:0]                  z0;
    logic [CHI2_W-1:0]                          chi2;
  } fit_t;

  // Output track slot, 96 bits over the two output lanes
  typedef struct packed {
    logic                      valid;
    logic signed [PARAM_W-1:0] curv;
    logic signed [PARAM_W-1:0] phi0;
    logic signed [PARAM_W-1:0] cot;
    logic signed [PARAM_W-1:0] z0;
    logic [CHI2_W-1:0]         chi2;
    logic [NUM_LAYERS-1:0]     hits;
    logic [PATTERN_IDX_W-1:0]  pattern;
  } track_t;

  // Receiver configuration and path settings from the register block
  typedef struct packed {
    logic [FLAG_W-1:0] error_mask;
    logic [LAT_W-1:0]  latency;
  } trk_cfg_t;

  // Model load bus request
  typedef struct packed {
    logic                    wr_valid;
    logic                    rd_valid;
    logic                    bank;
    logic [ITEM_ADDR_W-1:0]  addr;
    logic [LOAD_DATA_W-1:0]  wdata;
    logic [LOAD_CHECK_W-1:0] wcheck;
  } trk_load_req_t;

  // Scalar items of one bank, decoded, with their error marks
  typedef struct packed {
    logic [PATTERN_IDX_W:0]                pattern_count;
    logic [2:0]                            match_min;
    logic [2:0]                            dup_min;
    logic [GEN_W-1:0]                      generation;
    logic [NUM_SETS-1:0][CHI2_W-1:0]       chi2_cut;
    ss_param_t [NUM_LAYERS-1:0]            ss;
  } trk_scalars_t;

  // SECDED error marks of the scalar items of one bank, by unit that reads them
  typedef struct packed {
    logic stub_sbe;
    logic stub_dbe;
    logic match_sbe;
    logic match_dbe;
    logic sel_sbe;
    logic sel_dbe;
    logic out_sbe;
    logic out_dbe;
  } trk_scalar_err_t;

  function automatic logic [PATTERN_DATA_W-1:0] pattern_pack(pattern_t pattern);
    return PATTERN_DATA_W'(pattern);
  endfunction

endpackage
