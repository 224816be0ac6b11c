// Track register block. The AXI4-Lite front end, the counters, the interrupt
// logic, CTRL and the model store port are modules shared with the classifier's
// register block, and we add the track registers, their decode and the
// statistics. Frame events come from the release strobe at T0 + L, and receiver
// events from the receiver's event port.
module ashl_trk_regs
  import ashl_pkg::AXI_ADDR_W;
  import ashl_pkg::AXI_DATA_W;
  import ashl_pkg::COUNTER_W;
  import ashl_pkg::NUM_LANES;
  import ashl_pkg::NUM_LANE_ERR_KINDS;
  import ashl_pkg::LANE_ERR_CRC;
  import ashl_pkg::LANE_ERR_LENGTH;
  import ashl_pkg::LANE_ERR_TIMING;
  import ashl_pkg::LANE_ERR_XID;
  import ashl_pkg::FLAG_W;
  import ashl_pkg::RX_OFFSET_W;
  import ashl_pkg::RX_OFFSET_MIN;
  import ashl_pkg::rx_cfg_t;
  import ashl_trk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
           ashl_axil_if.slave         axi,
           ashl_rx_event_if.snk       rx_event,
    output rx_cfg_t                   rx_cfg_o,
           ashl_trk_csr_if.regs       csr,
           ashl_model_request_if.regs model_request,
           ashl_trk_release_if.snk    frames,
    output logic                      dp_rst_no,
    output logic                      irq_o
);

  localparam int unsigned NumCounts = NUM_TRUNC + 2;
  localparam int unsigned CountDropLayer = NUM_TRUNC;
  localparam int unsigned CountDropRange = NUM_TRUNC + 1;
  localparam logic [AXI_ADDR_W-1:0] StatLast = REG_STAT_FIRST + AXI_ADDR_W'(4 * (NUM_STATS - 1));

  // Identification values
  localparam logic [31:0] ConfigWord = {
    4'(NUM_TRACKS), 4'(NUM_FITTERS), 8'(NUM_SLOTS), 8'(NUM_ROADS), 8'(NUM_LANES)
  };
  localparam logic [31:0] VersionWord = {16'd0, 8'(VERSION_MAJOR), 8'(VERSION_MINOR)};

  if (NUM_TRACKS > 15 || NUM_FITTERS > 15 || NUM_SLOTS > 255 || NUM_ROADS > 255)
  begin : g_config_fit
    $error("a build size does not fit its CONFIG field");
  end

  // Interrupt sources in use, bit 9 has none
  localparam logic [NUM_IRQ-1:0] IrqSources = NUM_IRQ'((1 << IRQ_LINK_ERROR) | (1 << IRQ_LOCK_LOST)
      | (1 << IRQ_MARKER_ERROR) | (1 << IRQ_ECC_SBE) | (1 << IRQ_ECC_DBE) | (1 << IRQ_SWAP_DONE)
      | (1 << IRQ_DEFAULT) | (1 << IRQ_TRUNC) | (1 << IRQ_REFUSED) | (1 << IRQ_SEQ_LOCKED)
      | (1 << IRQ_STAT_DONE));

  // Address classes
  // Most classes look at the page bits alone, which leaves the low address bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_model_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr[1:0] == 2'b00
        && ((addr >= REG_MODEL_ADDR && addr <= REG_MODEL_INJECT_CHECK)
        || (addr >= REG_MODEL_WDATA_EXT && addr <= REG_MODEL_INJECT_EXT + AXI_ADDR_W'(12)));
  endfunction

  function automatic logic is_lane_err_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr[15:8] == REG_LANE_ERR[15:8] && addr[1:0] == 2'b00;
  endfunction

  // TRUNC_COUNT[0] to [5], DROP_LAYER and DROP_RANGE
  function automatic logic is_count_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr[15:5] == REG_TRUNC_COUNT[15:5] && addr[1:0] == 2'b00;
  endfunction

  function automatic logic is_stat_addr(logic [AXI_ADDR_W-1:0] addr);
    return addr >= REG_STAT_FIRST && addr <= StatLast && addr[1:0] == 2'b00;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Front end
  // The judging strobe of a write serves the classifier's monitor pages alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic wr_judged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wr_local;
  logic wr_forward;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [AXI_DATA_W-1:0] w_data;
  logic rd_forward;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic write_refused;
  logic read_refused;

  logic wr_refuse;
  logic wr_model;
  logic rd_refuse;
  logic rd_model;
  logic [AXI_DATA_W-1:0] rd_data;
  logic [AXI_DATA_W-1:0] model_data;
  logic refused_event;

  // Control and configuration
  logic soft_reset;
  logic in_soft_reset;
  logic dp_rst_n;
  logic [RX_OFFSET_W-1:0] rx_offset_q;
  logic [LAT_W-1:0] latency_q;
  logic [NUM_LANES-1:0] lane_enable_q;
  logic [7:0] lock_good_q;
  logic [7:0] lock_bad_q;
  logic [FLAG_W-1:0] error_mask_q;

  // Interrupts, sticky errors and counters
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [NUM_IRQ-1:0] irq_event;
  logic [2:0] err_sticky;
  logic [2:0] err_event;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] err_sticky_next;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [COUNTER_W-1:0] sbe_count;
  logic [COUNTER_W-1:0] dbe_count;
  logic [COUNTER_W-1:0] default_count;
  logic [COUNTER_W-1:0] marker_count;
  logic [NumCounts-1:0][COUNTER_W-1:0] frame_count;
  logic [COUNTER_W-1:0] lane_count;
  logic [NUM_LANE_ERR_KINDS-1:0][NUM_LANES-1:0] lane_event;

  // Statistics
  logic [INTERVAL_W-1:0] stat_interval;
  logic [COUNTER_W-1:0] stat_status;
  logic [NUM_STATS-1:0][STAT_W-1:0] stat_snapshot;
  logic stat_done;

  ashl_axil_slave u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi            (axi),
      .write_o        (wr_judged),
      .write_local_o  (wr_local),
      .write_forward_o(wr_forward),
      .write_addr_o   (aw_addr),
      .write_data_o   (w_data),
      .write_refuse_i (wr_refuse),
      .write_forward_i(wr_model),
      .read_forward_o (rd_forward),
      .read_addr_o    (ar_addr),
      .read_refuse_i  (rd_refuse),
      .read_forward_i (rd_model),
      .read_data_i    (rd_data),
      .forward_done_i (model_request.ack),
      .forward_err_i  (model_request.err),
      .forward_data_i (model_data),
      .write_refused_o(write_refused),
      .read_refused_o (read_refused)
  );

  // Write decode
  always_comb begin
    wr_refuse = 1'b0;
    wr_model  = 1'b0;

    if (is_model_addr(aw_addr)) begin
      wr_model = 1'b1;
    end else if (is_lane_err_addr(aw_addr) || is_count_addr(aw_addr) || is_stat_addr(aw_addr)) begin
      wr_refuse = 1'b0;
    end else begin
      unique case (aw_addr)
        REG_ID, REG_CONFIG, REG_VERSION, REG_STATUS, REG_LMIN, REG_LANE_LOCKED: ;
        REG_CTRL, REG_LANE_ENABLE, REG_LOCK_CFG, REG_ERROR_MASK: ;
        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STICKY: ;
        REG_SBE_COUNT, REG_DBE_COUNT, REG_DEFAULT_COUNT, REG_MARKER_ERRORS: ;
        REG_STAT_INTERVAL, REG_STAT_STATUS: ;
        REG_RX_OFFSET: begin
          wr_refuse = !soft_reset || w_data[RX_OFFSET_W-1:0] < RX_OFFSET_W'(RX_OFFSET_MIN);
        end
        REG_LATENCY: begin
          wr_refuse = !soft_reset || w_data[LAT_W-1:0] < LAT_W'(L_MIN)
                      || w_data[LAT_W-1:0] > LAT_W'(L_MAX);
        end
        default: wr_refuse = 1'b1;
      endcase
    end
  end

  function automatic logic write_hit(logic [AXI_ADDR_W-1:0] addr);
    return wr_local && aw_addr == addr;
  endfunction

  // Read decode
  logic [2:0] stat_index;

  assign stat_index = 3'(ar_addr[5:2] - REG_STAT_FIRST[5:2]);

  always_comb begin
    rd_refuse = 1'b0;
    rd_model  = 1'b0;
    rd_data   = '0;

    if (is_model_addr(ar_addr) || ar_addr == REG_STATUS) begin
      rd_model = 1'b1;
    end else if (is_lane_err_addr(ar_addr)) begin
      rd_data = AXI_DATA_W'(lane_count);
    end else if (is_count_addr(ar_addr)) begin
      rd_data = AXI_DATA_W'(frame_count[ar_addr[4:2]]);
    end else if (is_stat_addr(ar_addr)) begin
      rd_data = stat_snapshot[stat_index];
    end else begin
      unique case (ar_addr)
        REG_ID: rd_data = BLOCK_ID;
        REG_CONFIG: rd_data = ConfigWord;
        REG_VERSION: rd_data = VersionWord;
        REG_CTRL: rd_data[0] = soft_reset;
        REG_RX_OFFSET: rd_data[RX_OFFSET_W-1:0] = rx_offset_q;
        REG_LATENCY: rd_data[LAT_W-1:0] = latency_q;
        REG_LMIN: rd_data[LAT_W-1:0] = LAT_W'(L_MIN);
        REG_LANE_ENABLE: rd_data[NUM_LANES-1:0] = lane_enable_q;
        REG_LOCK_CFG: rd_data[15:0] = {lock_bad_q, lock_good_q};
        REG_LANE_LOCKED: rd_data[NUM_LANES-1:0] = rx_event.lane_locked;
        REG_ERROR_MASK: rd_data[FLAG_W-1:0] = error_mask_q;
        REG_IRQ_STATUS: rd_data[NUM_IRQ-1:0] = irq_status;
        REG_IRQ_ENABLE: rd_data[NUM_IRQ-1:0] = irq_enable;
        REG_ERR_STICKY: rd_data[2:0] = err_sticky;
        REG_SBE_COUNT: rd_data[COUNTER_W-1:0] = sbe_count;
        REG_DBE_COUNT: rd_data[COUNTER_W-1:0] = dbe_count;
        REG_DEFAULT_COUNT: rd_data[COUNTER_W-1:0] = default_count;
        REG_MARKER_ERRORS: rd_data[COUNTER_W-1:0] = marker_count;
        REG_STAT_INTERVAL: rd_data[INTERVAL_W-1:0] = stat_interval;
        REG_STAT_STATUS: rd_data[COUNTER_W-1:0] = stat_status;
        default: rd_refuse = 1'b1;
      endcase
    end
  end

  // Model store requests
  ashl_reg_model_port u_model_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (wr_forward),
      .write_addr_i   (aw_addr),
      .write_data_i   (w_data),
      .read_i         (rd_forward),
      .read_addr_i    (ar_addr),
      .seq_locked_i   (rx_event.seq_locked),
      .in_soft_reset_i(in_soft_reset),
      .model_request  (model_request),
      .read_data_o    (model_data)
  );

  assign refused_event = write_refused || read_refused;

  // Control and soft reset
  ashl_reg_ctrl u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write_hit(REG_CTRL)),
      .wdata_i        (w_data[1:0]),
      .soft_reset_o   (soft_reset),
      .in_soft_reset_o(in_soft_reset),
      .dp_rst_no      (dp_rst_n)
  );

  assign dp_rst_no = dp_rst_n;
  assign csr.soft_reset = in_soft_reset;

  // Configuration registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_offset_q   <= RX_OFFSET_W'(RX_OFFSET_MIN);
      latency_q     <= LAT_W'(L_RESET);
      lane_enable_q <= '1;
      lock_good_q   <= 8'd4;
      lock_bad_q    <= 8'd2;
      error_mask_q  <= ERROR_MASK_RESET;
    end else begin
      if (write_hit(REG_RX_OFFSET)) rx_offset_q <= w_data[RX_OFFSET_W-1:0];
      if (write_hit(REG_LATENCY)) latency_q <= w_data[LAT_W-1:0];
      if (write_hit(REG_LANE_ENABLE)) lane_enable_q <= w_data[NUM_LANES-1:0];
      if (write_hit(REG_LOCK_CFG)) begin
        lock_good_q <= w_data[7:0];
        lock_bad_q  <= w_data[15:8];
      end
      if (write_hit(REG_ERROR_MASK)) error_mask_q <= w_data[FLAG_W-1:0];
    end
  end

  assign rx_cfg_o.rx_offset = rx_offset_q;
  assign rx_cfg_o.lane_enable = lane_enable_q;
  assign rx_cfg_o.lock_good = lock_good_q;
  assign rx_cfg_o.lock_bad = lock_bad_q;
  assign csr.latency = latency_q;
  assign csr.error_mask = error_mask_q;

  // Frame events at T0 + L
  // A default frame counts as a default frame alone, whatever its context holds.
  logic frame_default;
  logic frame_counted;

  assign frame_default = frames.valid && frames.ctx.flags[FLAG_DEFAULT];
  assign frame_counted = frames.valid && !frames.ctx.flags[FLAG_DEFAULT];

  // Interrupt status and enable
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LINK_ERROR] = frame_counted && frames.ctx.flags[FLAG_LINK];
    irq_event[IRQ_LOCK_LOST] = rx_event.lock_lost;
    irq_event[IRQ_MARKER_ERROR] = rx_event.marker_error;
    irq_event[IRQ_ECC_SBE] = frame_counted && frames.ctx.sbe;
    irq_event[IRQ_ECC_DBE] = frame_counted && frames.ctx.flags[FLAG_ECC];
    irq_event[IRQ_SWAP_DONE] = model_request.swap_done;
    irq_event[IRQ_DEFAULT] = frame_default;
    irq_event[IRQ_TRUNC] = frame_counted && frames.ctx.flags[FLAG_TRUNC];
    irq_event[IRQ_REFUSED] = refused_event;
    irq_event[IRQ_SEQ_LOCKED] = rx_event.seq_locked_event;
    irq_event[IRQ_STAT_DONE] = stat_done;
  end

  ashl_reg_irq #(
      .WIDTH  (NUM_IRQ),
      .SOURCES(IrqSources)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (irq_event),
      .status_write_i(write_hit(REG_IRQ_STATUS)),
      .enable_write_i(write_hit(REG_IRQ_ENABLE)),
      .wdata_i       (w_data[NUM_IRQ-1:0]),
      .status_o      (irq_status),
      .enable_o      (irq_enable),
      .irq_o         (irq_o)
  );

  assign err_event = {
    model_request.swap_cancelled, model_request.shadow_write_refused, refused_event
  };

  ashl_reg_w1c #(
      .WIDTH(3)
  ) u_err_sticky (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_i      (err_event),
      .clear_i      (write_hit(REG_ERR_STICKY)),
      .clear_mask_i (w_data[2:0]),
      .status_o     (err_sticky),
      .status_next_o(err_sticky_next)
  );

  // Error counters
  ashl_reg_counter u_sbe_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(frame_counted && frames.ctx.sbe),
      .clear_i (write_hit(REG_SBE_COUNT)),
      .count_o (sbe_count)
  );

  ashl_reg_counter u_dbe_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(frame_counted && frames.ctx.flags[FLAG_ECC]),
      .clear_i (write_hit(REG_DBE_COUNT)),
      .count_o (dbe_count)
  );

  ashl_reg_counter u_default_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(frame_default),
      .clear_i (write_hit(REG_DEFAULT_COUNT)),
      .count_o (default_count)
  );

  ashl_reg_counter u_marker_count (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(rx_event.marker_error),
      .clear_i (write_hit(REG_MARKER_ERRORS)),
      .count_o (marker_count)
  );

  // Truncation and drop counters
  for (genvar c = 0; c < NUM_TRUNC; c++) begin : g_trunc
    ashl_reg_counter u_count (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .amount_i(frame_counted && frames.ctx.trunc[c]),
        .clear_i (write_hit(REG_TRUNC_COUNT + AXI_ADDR_W'(4 * c))),
        .count_o (frame_count[c])
    );
  end

  ashl_reg_counter #(
      .AMOUNT_W(STUB_COUNT_W)
  ) u_drop_layer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(frame_counted ? frames.ctx.counts.drop_layer : '0),
      .clear_i (write_hit(REG_DROP_LAYER)),
      .count_o (frame_count[CountDropLayer])
  );

  ashl_reg_counter #(
      .AMOUNT_W(STUB_COUNT_W)
  ) u_drop_range (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .amount_i(frame_counted ? frames.ctx.counts.drop_range : '0),
      .clear_i (write_hit(REG_DROP_RANGE)),
      .count_o (frame_count[CountDropRange])
  );

  // Lane error counters
  assign lane_event[LANE_ERR_CRC] = rx_event.lane_crc;
  assign lane_event[LANE_ERR_LENGTH] = rx_event.lane_length;
  assign lane_event[LANE_ERR_TIMING] = rx_event.lane_timing;
  assign lane_event[LANE_ERR_XID] = rx_event.lane_xid;

  ashl_reg_lane_err u_lane_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .event_i     (lane_event),
      .write_i     (wr_local),
      .write_addr_i(aw_addr),
      .read_addr_i (ar_addr),
      .read_count_o(lane_count)
  );

  // Statistics
  ashl_trk_regs_stat u_stat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dp_rst_ni       (dp_rst_n),
      .frames          (frames),
      .interval_write_i(write_hit(REG_STAT_INTERVAL)),
      .interval_i      (w_data[INTERVAL_W-1:0]),
      .interval_o      (stat_interval),
      .status_o        (stat_status),
      .snapshot_o      (stat_snapshot),
      .done_o          (stat_done)
  );

endmodule
