// Track model store. The shared window serves MODEL_* requests one at a time and
// sends every load, with its SECDED code, over the load bus to the shadow bank.
// Patterns live in the matcher and constant columns in the fitters, while the
// scalar items of both banks are held and decoded here. The shared swap control
// flips the active bank at the armed slot and then drains the old bank.
module ashl_trk_model
  import ashl_pkg::AXI_ADDR_W;
  import ashl_pkg::AXI_DATA_W;
  import ashl_pkg::ITEM_ADDR_W;
  import ashl_pkg::XID_W;
  import ashl_pkg::GEN_W;
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_trk_csr_if.unit csr,
    ashl_model_request_if.store model_request,
    ashl_bank_if.store bank,
    ashl_trk_load_if.store load,
    ashl_trk_items_if.store items
);

  localparam int unsigned NumWords = LOAD_DATA_W / AXI_DATA_W;
  localparam int unsigned HighW = LOAD_DATA_W - AXI_DATA_W;
  localparam int unsigned FirstExt = 2;
  localparam int unsigned NumTargets = 3;
  localparam int unsigned ExtIndexLsb = 2;
  localparam int unsigned ExtIndexW = $clog2(NumWords - FirstExt);
  localparam int unsigned ExtBlockLsb = ExtIndexLsb + ExtIndexW;

  // Item address map
  function automatic logic is_pattern_item(logic [ITEM_ADDR_W-1:0] addr);
    return addr < ITEM_PATTERN + ITEM_ADDR_W'(NUM_PATTERNS);
  endfunction

  function automatic logic is_scalar_item(logic [ITEM_ADDR_W-1:0] addr);
    logic [ITEM_ADDR_W-1:0] offset;
    offset = addr - ITEM_PATTERN_COUNT;
    if (addr < ITEM_PATTERN_COUNT) return 1'b0;
    if (offset <= ITEM_GENERATION - ITEM_PATTERN_COUNT) return 1'b1;
    if (addr >= ITEM_CHI2_CUT && addr < ITEM_CHI2_CUT + ITEM_ADDR_W'(NUM_SETS)) return 1'b1;
    if (addr >= ITEM_SS_PHI && addr < ITEM_SS_PHI + ITEM_ADDR_W'(NUM_LAYERS)) return 1'b1;
    if (addr >= ITEM_SS_Z && addr < ITEM_SS_Z + ITEM_ADDR_W'(NUM_LAYERS)) return 1'b1;
    return 1'b0;
  endfunction

  // Used bits of a scalar item; the others are stored as zero
  function automatic logic [ITEM_W-1:0] scalar_mask(logic [ITEM_ADDR_W-1:0] addr);
    if (addr == ITEM_PATTERN_COUNT) return ITEM_W'((1 << PATTERN_IDX_W) - 1);
    if (addr == ITEM_MATCH_MIN || addr == ITEM_DUP_MIN) return ITEM_W'(7);
    if (addr == ITEM_GENERATION) return ITEM_W'((1 << GEN_W) - 1);
    if (addr < ITEM_SS_PHI) return ITEM_W'((1 << CHI2_W) - 1);
    if (addr < ITEM_SS_Z) return ITEM_W'((1 << (SHIFT_W + PHI_W)) - 1);
    return ITEM_W'((1 << (SHIFT_W + Z_W)) - 1);
  endfunction

  // Column address: target in bits 10:9, set in 8:6, variant in 5:3, column in 2:0
  function automatic logic is_const_item(logic [ITEM_ADDR_W-1:0] addr);
    logic [ITEM_ADDR_W-1:0] offset;
    offset = addr - ITEM_CONST;
    if (addr < ITEM_CONST) return 1'b0;
    if (offset >= ITEM_ADDR_W'(NumTargets << CONST_TARGET_LSB)) return 1'b0;
    if (offset[5:3] >= VARIANT_W'(NUM_VARIANTS)) return 1'b0;
    return offset[2:0] < 3'(NUM_COLUMNS);
  endfunction

  // Window
  logic decode;
  logic op_we;
  logic [AXI_ADDR_W-1:0] op_addr;
  logic [AXI_DATA_W-1:0] op_wdata;
  logic addr_sel;
  logic data_sel;
  logic [NumWords-1:1] wdata_sel;
  logic [NumWords-1:1] rdata_sel;
  logic [NumWords-1:0] inject_sel;
  logic inject_check_sel;
  logic wdata_ext;
  logic rdata_ext;
  logic inject_ext;
  logic [ExtIndexW-1:0] ext_index;
  logic [AXI_DATA_W-1:0] reg_rdata;
  logic reg_refused;
  logic reg_err;
  logic [ITEM_ADDR_W-1:0] item_addr;
  logic [HighW-1:0] wdata_hi;
  logic [HighW-1:0] rdata_hi;
  logic [LOAD_CHECK_W-1:0] rcheck;
  logic [AXI_DATA_W-1:0] inject_lo;
  logic [HighW-1:0] inject_hi;
  logic [LOAD_CHECK_W-1:0] inject_check;
  logic [NumWords-1:1][AXI_DATA_W-1:0] wdata_words;
  logic [NumWords-1:1][AXI_DATA_W-1:0] rdata_words;
  logic [NumWords-1:1][AXI_DATA_W-1:0] inject_words;

  // Item encode
  logic item_pattern;
  logic item_scalar;
  logic item_const;
  logic item_valid;
  logic [LOAD_DATA_W-1:0] item_mask;
  logic [LOAD_CHECK_W-1:0] check_mask;
  logic [LOAD_DATA_W-1:0] item_data;
  logic [PATTERN_CHECK_W-1:0] check_narrow;
  logic [COLUMN_CHECK_W-1:0] check_column;
  logic [LOAD_CHECK_W-1:0] item_check;
  logic [LOAD_DATA_W-1:0] return_data;
  logic [LOAD_CHECK_W-1:0] return_check;
  logic [ITEM_W-1:0] scalar_rdata;
  logic [ITEM_CHECK_W-1:0] scalar_rcheck;
  logic [GEN_W-1:0] gen_active;

  // Load bus
  trk_load_req_t request;

  // Bank state
  logic ctrl_write;
  logic data_write;
  logic ctrl_refused;
  logic write_locked;
  logic read_locked;
  logic shadow_bank;
  logic armed;
  logic draining;
  logic active;
  logic [XID_W-1:0] arm_xid;
  logic [XID_W-1:0] last_swap_xid;

  ashl_model_window #(
      .DATA_W          (LOAD_DATA_W),
      .CHECK_W         (LOAD_CHECK_W),
      .INJECT_CHECK_LSB(0),
      .WR_LAT          (LOAD_WR_LAT),
      .RD_LAT          (LOAD_RD_LAT)
  ) u_window (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_i             (model_request.req),
      .we_i              (model_request.we),
      .addr_i            (model_request.addr),
      .wdata_i           (model_request.wdata),
      .ack_o             (model_request.ack),
      .err_o             (model_request.err),
      .rdata_o           (model_request.rdata),
      .decode_o          (decode),
      .op_we_o           (op_we),
      .op_addr_o         (op_addr),
      .op_wdata_o        (op_wdata),
      .addr_sel_i        (addr_sel),
      .data_sel_i        (data_sel),
      .wdata_sel_i       (wdata_sel),
      .inject_sel_i      (inject_sel),
      .inject_check_sel_i(inject_check_sel),
      .reg_rdata_i       (reg_rdata),
      .reg_err_i         (reg_err),
      .item_addr_o       (item_addr),
      .item_valid_i      (item_valid),
      .item_mask_i       (item_mask),
      .check_mask_i      (check_mask),
      .item_data_o       (item_data),
      .item_check_i      (item_check),
      .write_locked_i    (write_locked),
      .read_locked_i     (read_locked),
      .wdata_hi_o        (wdata_hi),
      .rdata_hi_o        (rdata_hi),
      .rcheck_o          (rcheck),
      .inject_lo_o       (inject_lo),
      .inject_hi_o       (inject_hi),
      .inject_check_o    (inject_check),
      .shadow_bank_i     (shadow_bank),
      .load_wr_o         (request.wr_valid),
      .load_rd_o         (request.rd_valid),
      .load_bank_o       (request.bank),
      .load_addr_o       (request.addr),
      .load_wdata_o      (request.wdata),
      .load_wcheck_o     (request.wcheck),
      .return_data_i     (return_data),
      .return_check_i    (return_check)
  );

  assign load.request = request;

  // Item encode
  assign item_pattern = is_pattern_item(item_addr);
  assign item_scalar  = is_scalar_item(item_addr);
  assign item_const   = is_const_item(item_addr);
  assign item_valid   = item_pattern || item_scalar || item_const;

  always_comb begin
    item_mask  = '1;
    check_mask = '1;
    if (item_pattern) begin
      item_mask  = LOAD_DATA_W'({PATTERN_DATA_W{1'b1}});
      check_mask = LOAD_CHECK_W'({PATTERN_CHECK_W{1'b1}});
    end else if (!item_const) begin
      item_mask  = LOAD_DATA_W'(scalar_mask(item_addr));
      check_mask = LOAD_CHECK_W'({ITEM_CHECK_W{1'b1}});
    end
  end

  // A scalar item is zero above bit 31 here and has the same Hamming positions as a
  // pattern, so the pattern encoder gives its code too.
  ashl_secded_enc #(
      .DATA_W(PATTERN_DATA_W)
  ) u_enc_narrow (
      .data_i (item_data[PATTERN_DATA_W-1:0]),
      .check_o(check_narrow)
  );

  ashl_secded_enc #(
      .DATA_W(COLUMN_DATA_W)
  ) u_enc_column (
      .data_i (item_data),
      .check_o(check_column)
  );

  assign item_check   = item_const ? check_column : LOAD_CHECK_W'(check_narrow);

  // Read-back from the matcher, the fitters and the scalar items
  assign return_data  = load.rdata_match | load.rdata_fit | LOAD_DATA_W'(scalar_rdata);
  assign return_check = load.rcheck_match | load.rcheck_fit | LOAD_CHECK_W'(scalar_rcheck);

  ashl_trk_model_scalars u_scalars (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (request),
      .rdata_o     (scalar_rdata),
      .rcheck_o    (scalar_rcheck),
      .scalars_o   (items.scalars),
      .err_o       (items.err),
      .gen_active_o(gen_active)
  );

  // Register decode
  // The extension registers come in blocks of four, with the word index in bits 3:2.
  assign ext_index = op_addr[ExtIndexLsb+:ExtIndexW];
  assign wdata_ext = op_addr[AXI_ADDR_W-1:ExtBlockLsb] == REG_MODEL_WDATA_EXT[AXI_ADDR_W-1:ExtBlockLsb]
                   && op_addr[ExtIndexLsb-1:0] == '0;
  assign rdata_ext = op_addr[AXI_ADDR_W-1:ExtBlockLsb] == REG_MODEL_RDATA_EXT[AXI_ADDR_W-1:ExtBlockLsb]
                   && op_addr[ExtIndexLsb-1:0] == '0;
  assign inject_ext = op_addr[AXI_ADDR_W-1:ExtBlockLsb] == REG_MODEL_INJECT_EXT[AXI_ADDR_W-1:ExtBlockLsb]
                    && op_addr[ExtIndexLsb-1:0] == '0;

  assign addr_sel = op_addr == REG_MODEL_ADDR;
  assign data_sel = op_addr == REG_MODEL_DATA;
  assign wdata_sel[1] = op_addr == REG_MODEL_WDATA_HI;
  assign rdata_sel[1] = op_addr == REG_MODEL_RDATA_HI;
  assign inject_sel[0] = op_addr == REG_MODEL_INJECT_LO;
  assign inject_sel[1] = op_addr == REG_MODEL_INJECT_HI;
  assign inject_check_sel = op_addr == REG_MODEL_INJECT_CHECK;

  for (genvar k = FirstExt; k < NumWords; k++) begin : g_ext
    assign wdata_sel[k]  = wdata_ext && ext_index == ExtIndexW'(k - FirstExt);
    assign rdata_sel[k]  = rdata_ext && ext_index == ExtIndexW'(k - FirstExt);
    assign inject_sel[k] = inject_ext && ext_index == ExtIndexW'(k - FirstExt);
  end

  assign ctrl_write   = decode && op_we && op_addr == REG_SWAP_CTRL;
  assign data_write   = decode && op_we && data_sel;

  // Read multiplexer
  assign wdata_words  = wdata_hi;
  assign rdata_words  = rdata_hi;
  assign inject_words = inject_hi;

  always_comb begin
    reg_rdata   = '0;
    reg_refused = 1'b0;
    unique case (op_addr)
      REG_MODEL_ADDR: reg_rdata[ITEM_ADDR_W-1:0] = item_addr;
      REG_MODEL_DATA: ;
      REG_MODEL_INJECT_LO: reg_rdata = inject_lo;
      REG_MODEL_RCHECK: reg_rdata[LOAD_CHECK_W-1:0] = rcheck;
      REG_MODEL_INJECT_CHECK: reg_rdata[LOAD_CHECK_W-1:0] = inject_check;
      REG_SWAP_CTRL: reg_rdata[XID_W-1:0] = arm_xid;
      REG_SWAP_STATUS: begin
        reg_rdata[0] = armed;
        reg_rdata[1] = draining;
        reg_rdata[2] = active;
        reg_rdata[16+:XID_W] = last_swap_xid;
      end
      REG_GEN_ACTIVE: reg_rdata[GEN_W-1:0] = gen_active;
      default: begin
        reg_refused = !(|wdata_sel || |rdata_sel || |inject_sel[NumWords-1:1]);
        for (int unsigned k = 1; k < NumWords; k++) begin
          if (wdata_sel[k]) reg_rdata = wdata_words[k];
          if (rdata_sel[k]) reg_rdata = rdata_words[k];
          if (inject_sel[k]) reg_rdata = inject_words[k];
        end
      end
    endcase
  end

  assign reg_err = reg_refused || ctrl_refused;

  // Bank swap
  ashl_swap_ctl #(
      .DRAIN_CYCLES(ashl_trk_pkg::DRAIN_CYCLES)
  ) u_swap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_reset_i    (csr.soft_reset),
      .seq_locked_i    (bank.seq_locked),
      .slot_start_i    (bank.slot_start),
      .slot_xid_i      (bank.slot_xid),
      .ctrl_write_i    (ctrl_write),
      .ctrl_wdata_i    (op_wdata),
      .data_write_i    (data_write),
      .ctrl_refused_o  (ctrl_refused),
      .write_locked_o  (write_locked),
      .read_locked_o   (read_locked),
      .tag_o           (bank.tag),
      .active_o        (active),
      .armed_o         (armed),
      .draining_o      (draining),
      .arm_xid_o       (arm_xid),
      .last_swap_xid_o (last_swap_xid),
      .done_o          (model_request.swap_done),
      .shadow_refused_o(model_request.shadow_write_refused),
      .cancelled_o     (model_request.swap_cancelled)
  );

  assign shadow_bank = !active;
  assign bank.active = active;
  assign model_request.swap_armed = armed;
  assign model_request.swap_draining = draining;

endmodule
