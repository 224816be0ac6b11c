// Model store. We serve the model window one request at a time, add the SECDED
// code to every load and send it over the load bus to the shadow bank, and read
// the shadow bank back at the fixed bus latency. An armed swap flips the active
// bank at the slot whose sequencer ID matches, and then the old bank drains.
module ashl_model
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    ashl_csr_if.unit csr,
    ashl_model_request_if.store model_request,
    ashl_bank_if.store bank,
    ashl_load_if.store load
);

  // The drain takes two slots more in the cascade build, because its pipeline is longer.
  localparam int unsigned DrainCycles = CASCADE ? DRAIN_CYCLES_CASC : DRAIN_CYCLES;
  localparam int unsigned HighW = PAIR_W - ITEM_W;
  localparam int unsigned CheckLsb = 16;
  localparam logic [4:0] LastEnginePage = 5'(32'(ITEM_ENGINE_BASE[15:11]) + NUM_ENGINES - 1);

  // Item address map
  function automatic logic is_pair_item(logic [ITEM_ADDR_W-1:0] addr);
    logic [10:0] offset;
    offset = addr[10:0];
    return addr >= ITEM_ENGINE_BASE && offset >= ENG_L1 && offset < ENG_LEAF;
  endfunction

  function automatic logic is_valid_item(logic [ITEM_ADDR_W-1:0] addr);
    logic [10:0] offset;
    offset = addr[10:0];
    if (addr < ITEM_ENGINE_BASE) begin
      if (addr < ITEM_OBJ_THRESH) return 1'b1;
      if (addr <= ITEM_GENERATION) return 1'b1;
      if (addr >= ITEM_LOG_NUM && addr < ITEM_EXP_DEN + 16'd8) return addr[2:0] != 3'd7;
      return 1'b0;
    end
    if (addr[15:11] > LastEnginePage) return 1'b0;
    if (offset == ENG_WINDOWS) return 1'b1;
    if (offset >= ENG_ROOT && offset < ENG_ROOT + 11'(TREES_PER_ENGINE)) return 1'b1;
    if (offset >= ENG_L1 && offset < ENG_L1 + 11'(TREES_PER_ENGINE)) return 1'b1;
    if (offset >= ENG_L2 && offset < ENG_L2 + 11'(2 * TREES_PER_ENGINE)) return 1'b1;
    if (offset >= ENG_L3 && offset < ENG_L3 + 11'(4 * TREES_PER_ENGINE)) return 1'b1;
    if (offset >= ENG_L4 && offset < ENG_L4 + 11'(8 * TREES_PER_ENGINE)) return 1'b1;
    if (offset >= ENG_L5 && offset < ENG_L5 + 11'(16 * TREES_PER_ENGINE)) return 1'b1;
    if (offset >= ENG_LEAF && offset < ENG_LEAF + 11'(32 * TREES_PER_ENGINE)) return 1'b1;
    return 1'b0;
  endfunction

  // Window
  logic decode;
  logic op_we;
  logic [AXI_ADDR_W-1:0] op_addr;
  logic [AXI_DATA_W-1:0] op_wdata;
  logic addr_sel;
  logic data_sel;
  logic [1:1] wdata_sel;
  logic [1:0] inject_sel;
  logic inject_check_sel;
  logic [AXI_DATA_W-1:0] reg_rdata;
  logic reg_refused;
  logic reg_err;
  logic [ITEM_ADDR_W-1:0] item_addr;
  logic [HighW-1:0] wdata_hi;
  logic [HighW-1:0] rdata_hi;
  logic [CHECK_W-1:0] rcheck;
  logic [ITEM_W-1:0] inject_lo;
  logic [HighW-1:0] inject_hi;
  logic [CHECK_W-1:0] inject_check;

  // Item encode
  logic item_pair;
  logic item_valid;
  logic [PAIR_W-1:0] item_mask;
  logic [PAIR_W-1:0] item_data;
  logic [CHECK_W-1:0] check_pair;
  logic [CHECK_W-1:0] check_word;
  logic [CHECK_W-1:0] item_check;
  logic [PAIR_W-1:0] return_data;
  logic [CHECK_W-1:0] return_check;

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
      .DATA_W          (PAIR_W),
      .CHECK_W         (CHECK_W),
      .INJECT_CHECK_LSB(CheckLsb),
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
      .check_mask_i      ('1),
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
      .load_wr_o         (load.wr_valid),
      .load_rd_o         (load.rd_valid),
      .load_bank_o       (load.bank),
      .load_addr_o       (load.addr),
      .load_wdata_o      (load.wdata),
      .load_wcheck_o     (load.wcheck),
      .return_data_i     (return_data),
      .return_check_i    (return_check)
  );

  // Item encode
  // Narrow items keep their upper bits zero, so the flip mask reaches them only in pairs.
  assign item_pair  = is_pair_item(item_addr);
  assign item_valid = is_valid_item(item_addr);
  assign item_mask  = item_pair ? '1 : PAIR_W'({ITEM_W{1'b1}});

  ashl_secded_enc #(
      .DATA_W(PAIR_W)
  ) u_enc_pair (
      .data_i (item_data),
      .check_o(check_pair)
  );

  ashl_secded_enc #(
      .DATA_W(ITEM_W)
  ) u_enc_word (
      .data_i (item_data[ITEM_W-1:0]),
      .check_o(check_word)
  );

  assign item_check = item_pair ? check_pair : check_word;

  assign return_data = load.rdata_sort | load.rdata_feat | load.rdata_tree | load.rdata_score
                     | load.rdata_xform;
  assign return_check = load.rcheck_sort | load.rcheck_feat | load.rcheck_tree | load.rcheck_score
                      | load.rcheck_xform;

  // Register decode
  assign addr_sel = op_addr == REG_MODEL_ADDR;
  assign data_sel = op_addr == REG_MODEL_DATA;
  assign wdata_sel[1] = op_addr == REG_MODEL_WDATA_HI;
  assign inject_sel[0] = op_addr == REG_MODEL_INJECT_LO;
  assign inject_sel[1] = op_addr == REG_MODEL_INJECT_HI;
  assign inject_check_sel = op_addr == REG_MODEL_INJECT_HI;
  assign ctrl_write = decode && op_we && op_addr == REG_SWAP_CTRL;
  assign data_write = decode && op_we && data_sel;

  always_comb begin
    reg_rdata   = '0;
    reg_refused = 1'b0;
    unique case (op_addr)
      REG_MODEL_ADDR:      reg_rdata[ITEM_ADDR_W-1:0] = item_addr;
      REG_MODEL_WDATA_HI:  reg_rdata[HighW-1:0] = wdata_hi;
      REG_MODEL_DATA:      ;
      REG_MODEL_RDATA_HI: begin
        reg_rdata[HighW-1:0]         = rdata_hi;
        reg_rdata[CheckLsb+:CHECK_W] = rcheck;
      end
      REG_MODEL_INJECT_LO: reg_rdata = inject_lo;
      REG_MODEL_INJECT_HI: begin
        reg_rdata[HighW-1:0]         = inject_hi;
        reg_rdata[CheckLsb+:CHECK_W] = inject_check;
      end
      REG_SWAP_CTRL:       reg_rdata[XID_W-1:0] = arm_xid;
      REG_SWAP_STATUS: begin
        reg_rdata[0] = armed;
        reg_rdata[1] = draining;
        reg_rdata[2] = active;
        reg_rdata[16+:XID_W] = last_swap_xid;
      end
      REG_GEN_ACTIVE:      reg_rdata[GEN_W-1:0] = load.gen_active;
      default:             reg_refused = 1'b1;
    endcase
  end

  assign reg_err = reg_refused || ctrl_refused;

  // Bank swap
  ashl_swap_ctl #(
      .DRAIN_CYCLES(DrainCycles)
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
