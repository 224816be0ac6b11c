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

  localparam int unsigned WaitW = $clog2(LOAD_RD_LAT + 1);
  // The drain takes two slots more in the cascade build, because its pipeline is longer.
  localparam int unsigned DrainCycles = CASCADE ? DRAIN_CYCLES_CASC : DRAIN_CYCLES;
  localparam int unsigned DrainW = $clog2(DrainCycles);
  localparam int unsigned HighW = PAIR_W - ITEM_W;
  localparam logic [4:0] LastEnginePage = 5'(32'(ITEM_ENGINE_BASE[15:11]) + NUM_ENGINES - 1);

  typedef enum logic [1:0] {
    StIdle,
    StDecode,
    StLoadWrite,
    StLoadRead
  } state_e;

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

  state_e state_q;

  // Captured request
  logic op_we_q;
  logic [AXI_ADDR_W-1:0] op_addr_q;
  logic [AXI_DATA_W-1:0] op_wdata_q;

  // Window registers
  logic [ITEM_ADDR_W-1:0] item_addr_q;
  logic [HighW-1:0] wdata_hi_q;
  logic [HighW-1:0] rdata_hi_q;
  logic [CHECK_W-1:0] rcheck_q;
  logic [ITEM_W-1:0] inject_lo_q;
  logic [HighW-1:0] inject_hi_q;
  logic [CHECK_W-1:0] inject_check_q;

  // Bank state
  logic active_q;
  logic armed_q;
  logic draining_q;
  logic [XID_W-1:0] arm_xid_q;
  logic [XID_W-1:0] last_swap_xid_q;
  logic [XID_W-1:0] slot_xid_q;
  logic [1:0] locked_delay_q;
  logic [DrainW-1:0] drain_count_q;

  // Load bus and answers
  logic load_wr_q;
  logic load_rd_q;
  logic load_bank_q;
  logic [ITEM_ADDR_W-1:0] load_addr_q;
  logic [PAIR_W-1:0] load_wdata_q;
  logic [CHECK_W-1:0] load_wcheck_q;
  logic [WaitW-1:0] wait_q;
  logic ack_q;
  logic err_q;
  logic [AXI_DATA_W-1:0] rdata_q;
  logic shadow_refused_q;
  logic cancelled_q;
  logic done_q;

  logic item_pair;
  logic item_valid;
  logic [PAIR_W-1:0] item_data;
  logic [CHECK_W-1:0] check_pair;
  logic [CHECK_W-1:0] check_word;
  logic [PAIR_W-1:0] inject_data;
  logic [PAIR_W-1:0] return_data;
  logic [CHECK_W-1:0] return_check;

  logic decode;
  logic data_access;
  logic write_refused;
  logic write_issue;
  logic read_refused;
  logic read_issue;
  logic swap_access;
  logic swap_arm;
  logic swap_now;
  logic arm_refused;
  logic now_refused;
  logic [XID_W-1:0] arm_distance;
  logic slot_match;
  logic [AXI_DATA_W-1:0] reg_rdata;
  logic reg_refused;

  // Item encode
  assign item_pair  = is_pair_item(item_addr_q);
  assign item_valid = is_valid_item(item_addr_q);
  assign item_data  = item_pair ? {wdata_hi_q, op_wdata_q} : {{HighW{1'b0}}, op_wdata_q};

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

  // Apply the upper flip mask to pairs only, because narrow items keep their upper bits zero.
  assign inject_data = {item_pair ? inject_hi_q : {HighW{1'b0}}, inject_lo_q};

  // Request decode
  assign decode = state_q == StDecode;
  assign data_access = decode && op_addr_q == REG_MODEL_DATA;
  assign write_refused = data_access && op_we_q && (armed_q || draining_q || !item_valid);
  assign write_issue = data_access && op_we_q && !write_refused;
  // Refuse a read judged in the swap cycle too, because it would reach the bank that turns active.
  assign read_refused = data_access && !op_we_q && (draining_q || slot_match || !item_valid);
  assign read_issue = data_access && !op_we_q && !read_refused;

  assign swap_access = decode && op_we_q && op_addr_q == REG_SWAP_CTRL;
  assign swap_arm = swap_access && op_wdata_q[30];
  assign swap_now = swap_access && op_wdata_q[31];
  assign arm_distance = op_wdata_q[XID_W-1:0] - slot_xid_q;
  assign arm_refused = swap_now || !locked_delay_q[1] || csr.soft_reset || armed_q || draining_q
                     || arm_distance < XID_W'(SWAP_MIN_AHEAD) || arm_distance[XID_W-1];
  assign now_refused = swap_arm || !csr.soft_reset || armed_q || draining_q;

  always_comb begin
    reg_rdata   = '0;
    reg_refused = 1'b0;
    unique case (op_addr_q)
      REG_MODEL_ADDR: reg_rdata[ITEM_ADDR_W-1:0] = item_addr_q;
      REG_MODEL_WDATA_HI: reg_rdata[HighW-1:0] = wdata_hi_q;
      REG_MODEL_DATA: ;
      REG_MODEL_RDATA_HI: begin
        reg_rdata[HighW-1:0]   = rdata_hi_q;
        reg_rdata[16+:CHECK_W] = rcheck_q;
      end
      REG_MODEL_INJECT_LO: reg_rdata = inject_lo_q;
      REG_MODEL_INJECT_HI: begin
        reg_rdata[HighW-1:0]   = inject_hi_q;
        reg_rdata[16+:CHECK_W] = inject_check_q;
      end
      REG_SWAP_CTRL: reg_rdata[XID_W-1:0] = arm_xid_q;
      REG_SWAP_STATUS: begin
        reg_rdata[0] = armed_q;
        reg_rdata[1] = draining_q;
        reg_rdata[2] = active_q;
        reg_rdata[16+:XID_W] = last_swap_xid_q;
      end
      REG_GEN_ACTIVE: reg_rdata[GEN_W-1:0] = load.gen_active;
      default: reg_refused = 1'b1;
    endcase
  end

  // Request sequencing and window registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      op_we_q        <= 1'b0;
      op_addr_q      <= '0;
      op_wdata_q     <= '0;
      item_addr_q    <= '0;
      wdata_hi_q     <= '0;
      rdata_hi_q     <= '0;
      rcheck_q       <= '0;
      inject_lo_q    <= '0;
      inject_hi_q    <= '0;
      inject_check_q <= '0;
      wait_q         <= '0;
      ack_q          <= 1'b0;
      err_q          <= 1'b0;
      rdata_q        <= '0;
    end else begin
      ack_q <= 1'b0;
      err_q <= 1'b0;

      unique case (state_q)
        StIdle: begin
          if (model_request.req) begin
            op_we_q    <= model_request.we;
            op_addr_q  <= model_request.addr;
            op_wdata_q <= model_request.wdata;
            state_q    <= StDecode;
          end
        end

        StDecode: begin
          if (write_issue) begin
            item_addr_q    <= item_addr_q + 1'b1;
            inject_lo_q    <= '0;
            inject_hi_q    <= '0;
            inject_check_q <= '0;
            wait_q         <= WaitW'(LOAD_WR_LAT);
            state_q        <= StLoadWrite;
          end else if (read_issue) begin
            wait_q  <= WaitW'(LOAD_RD_LAT);
            state_q <= StLoadRead;
          end else begin
            ack_q <= 1'b1;
            err_q   <= write_refused || read_refused || (swap_arm && arm_refused)
                     || (swap_now && now_refused) || reg_refused;
            rdata_q <= op_we_q ? '0 : reg_rdata;
            state_q <= StIdle;
            if (op_we_q) begin
              unique case (op_addr_q)
                REG_MODEL_ADDR: item_addr_q <= op_wdata_q[ITEM_ADDR_W-1:0];
                REG_MODEL_WDATA_HI: wdata_hi_q <= op_wdata_q[HighW-1:0];
                REG_MODEL_INJECT_LO: inject_lo_q <= op_wdata_q;
                REG_MODEL_INJECT_HI: begin
                  inject_hi_q    <= op_wdata_q[HighW-1:0];
                  inject_check_q <= op_wdata_q[16+:CHECK_W];
                end
                default: ;
              endcase
            end
          end
        end

        // Ack after the write lands
        StLoadWrite: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == '0) begin
            ack_q   <= 1'b1;
            rdata_q <= '0;
            state_q <= StIdle;
          end
        end

        // Read-back after LOAD_RD_LAT cycles
        StLoadRead: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == '0) begin
            ack_q       <= 1'b1;
            rdata_q     <= return_data[ITEM_W-1:0];
            rdata_hi_q  <= return_data[PAIR_W-1:ITEM_W];
            rcheck_q    <= return_check;
            item_addr_q <= item_addr_q + 1'b1;
            state_q     <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign model_request.ack   = ack_q;
  assign model_request.err   = err_q;
  assign model_request.rdata = rdata_q;

  // Load bus
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_wr_q     <= 1'b0;
      load_rd_q     <= 1'b0;
      load_bank_q   <= 1'b1;
      load_addr_q   <= '0;
      load_wdata_q  <= '0;
      load_wcheck_q <= '0;
    end else begin
      load_wr_q   <= write_issue;
      load_rd_q   <= read_issue;
      load_bank_q <= !active_q;
      if (write_issue || read_issue) begin
        load_addr_q <= item_addr_q;
      end
      if (write_issue) begin
        load_wdata_q  <= item_data ^ inject_data;
        load_wcheck_q <= (item_pair ? check_pair : check_word) ^ inject_check_q;
      end
    end
  end

  assign load.wr_valid = load_wr_q;
  assign load.rd_valid = load_rd_q;
  assign load.bank = load_bank_q;
  assign load.addr = load_addr_q;
  assign load.wdata = load_wdata_q;
  assign load.wcheck = load_wcheck_q;

  assign return_data = load.rdata_sort | load.rdata_feat | load.rdata_tree | load.rdata_score
                     | load.rdata_xform;
  assign return_check = load.rcheck_sort | load.rcheck_feat | load.rcheck_tree | load.rcheck_score
                      | load.rcheck_xform;

  // Bank swap
  assign slot_match = armed_q && !csr.soft_reset && bank.slot_start && bank.slot_xid == arm_xid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      armed_q          <= 1'b0;
      draining_q       <= 1'b0;
      arm_xid_q        <= '0;
      last_swap_xid_q  <= '0;
      slot_xid_q       <= '0;
      locked_delay_q   <= '0;
      drain_count_q    <= '0;
      shadow_refused_q <= 1'b0;
      cancelled_q      <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      shadow_refused_q <= 1'b0;
      cancelled_q      <= 1'b0;
      done_q           <= 1'b0;

      if (bank.slot_start) slot_xid_q <= bank.slot_xid;

      // We judge an arm against the lock as it was two cycles earlier (cycle A + 1 of the
      // write). The first ID of a new lock reaches slot_xid_q only in M + 2, and until then
      // slot_xid_q still holds the ID from before the reset.
      locked_delay_q <= {locked_delay_q[0], bank.seq_locked};

      // Swap requests
      if (swap_arm && !arm_refused) begin
        armed_q   <= 1'b1;
        arm_xid_q <= op_wdata_q[XID_W-1:0];
      end
      if (swap_now && !now_refused) active_q <= !active_q;
      if (data_access && op_we_q && (armed_q || draining_q)) begin
        armed_q          <= 1'b0;
        shadow_refused_q <= 1'b1;
      end

      // A matching slot wins over a disarm, because it has already been given the new bank.
      if (csr.soft_reset) begin
        if (armed_q) cancelled_q <= 1'b1;
        if (draining_q) done_q <= 1'b1;
        armed_q    <= 1'b0;
        draining_q <= 1'b0;
      end else if (slot_match) begin
        active_q        <= !active_q;
        armed_q         <= 1'b0;
        draining_q      <= 1'b1;
        last_swap_xid_q <= bank.slot_xid;
        drain_count_q   <= DrainW'(DrainCycles - 2);
      end else if (draining_q) begin
        drain_count_q <= drain_count_q - 1'b1;
        if (drain_count_q == '0) begin
          draining_q <= 1'b0;
          done_q     <= 1'b1;
        end
      end
    end
  end

  // Keep the tag combinational so that the matching slot gets the new bank as it starts.
  assign bank.tag = active_q ^ slot_match;
  assign bank.active = active_q;

  assign model_request.swap_armed = armed_q;
  assign model_request.swap_draining = draining_q;
  assign model_request.swap_done = done_q;
  assign model_request.shadow_write_refused = shadow_refused_q;
  assign model_request.swap_cancelled = cancelled_q;

endmodule
