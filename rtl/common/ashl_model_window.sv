// Indirect model window of a model store. We take one request at a time, answer
// the window registers at once, and send a MODEL_DATA access over the load bus to
// the shadow bank. A write is answered once its item is in its memory and a read
// once its codeword is back. The store decodes the addresses and encodes the item,
// so the same window serves items of any width up to DATA_W.
module ashl_model_window
  import ashl_pkg::AXI_ADDR_W;
  import ashl_pkg::AXI_DATA_W;
  import ashl_pkg::ITEM_ADDR_W;
#(
    parameter  int unsigned DATA_W           = ashl_pkg::PAIR_W,
    parameter  int unsigned CHECK_W          = ashl_pkg::CHECK_W,
    parameter  int unsigned INJECT_CHECK_LSB = 16,
    parameter  int unsigned WR_LAT           = ashl_pkg::LOAD_WR_LAT,
    parameter  int unsigned RD_LAT           = ashl_pkg::LOAD_RD_LAT,
    localparam int unsigned NUM_WORDS        = (DATA_W + AXI_DATA_W - 1) / AXI_DATA_W,
    localparam int unsigned HIGH_W           = DATA_W - AXI_DATA_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Request
    input  logic                  req_i,
    input  logic                  we_i,
    input  logic [AXI_ADDR_W-1:0] addr_i,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    output logic                  ack_o,
    output logic                  err_o,
    output logic [AXI_DATA_W-1:0] rdata_o,

    // Captured request and its decode
    output logic                  decode_o,
    output logic                  op_we_o,
    output logic [AXI_ADDR_W-1:0] op_addr_o,
    output logic [AXI_DATA_W-1:0] op_wdata_o,
    input  logic                  addr_sel_i,
    input  logic                  data_sel_i,
    input  logic [ NUM_WORDS-1:1] wdata_sel_i,
    input  logic [ NUM_WORDS-1:0] inject_sel_i,
    input  logic                  inject_check_sel_i,
    input  logic [AXI_DATA_W-1:0] reg_rdata_i,
    input  logic                  reg_err_i,

    // Item at MODEL_ADDR
    output logic [ITEM_ADDR_W-1:0] item_addr_o,
    input  logic                   item_valid_i,
    input  logic [     DATA_W-1:0] item_mask_i,
    input  logic [    CHECK_W-1:0] check_mask_i,
    output logic [     DATA_W-1:0] item_data_o,
    input  logic [    CHECK_W-1:0] item_check_i,
    input  logic                   write_locked_i,
    input  logic                   read_locked_i,

    // Window registers
    output logic [    HIGH_W-1:0] wdata_hi_o,
    output logic [    HIGH_W-1:0] rdata_hi_o,
    output logic [   CHECK_W-1:0] rcheck_o,
    output logic [AXI_DATA_W-1:0] inject_lo_o,
    output logic [    HIGH_W-1:0] inject_hi_o,
    output logic [   CHECK_W-1:0] inject_check_o,

    // Load bus
    input  logic                   shadow_bank_i,
    output logic                   load_wr_o,
    output logic                   load_rd_o,
    output logic                   load_bank_o,
    output logic [ITEM_ADDR_W-1:0] load_addr_o,
    output logic [     DATA_W-1:0] load_wdata_o,
    output logic [    CHECK_W-1:0] load_wcheck_o,
    input  logic [     DATA_W-1:0] return_data_i,
    input  logic [    CHECK_W-1:0] return_check_i
);

  localparam int unsigned WaitW = $clog2((WR_LAT > RD_LAT ? WR_LAT : RD_LAT) + 1);

  if (DATA_W <= AXI_DATA_W || INJECT_CHECK_LSB + CHECK_W > AXI_DATA_W) begin : g_size
    $error("ashl_model_window: DATA_W must exceed one register and the check field fit in one");
  end

  // Write the selected words of a register above its first word
  function automatic logic [HIGH_W-1:0] write_words(
      logic [HIGH_W-1:0] value, logic [NUM_WORDS-1:1] select, logic [AXI_DATA_W-1:0] word);
    logic [HIGH_W-1:0] result;
    result = value;
    for (int unsigned i = 0; i < HIGH_W; i++) begin
      if (select[i/AXI_DATA_W+1]) result[i] = word[i%AXI_DATA_W];
    end
    return result;
  endfunction

  typedef enum logic [1:0] {
    StIdle,
    StDecode,
    StLoadWrite,
    StLoadRead
  } state_e;

  state_e state_q;

  // Captured request
  logic op_we_q;
  logic [AXI_ADDR_W-1:0] op_addr_q;
  logic [AXI_DATA_W-1:0] op_wdata_q;

  // Window registers
  logic [ITEM_ADDR_W-1:0] item_addr_q;
  logic [HIGH_W-1:0] wdata_hi_q;
  logic [HIGH_W-1:0] rdata_hi_q;
  logic [CHECK_W-1:0] rcheck_q;
  logic [AXI_DATA_W-1:0] inject_lo_q;
  logic [HIGH_W-1:0] inject_hi_q;
  logic [CHECK_W-1:0] inject_check_q;

  // Load bus and answers
  logic load_wr_q;
  logic load_rd_q;
  logic load_bank_q;
  logic [ITEM_ADDR_W-1:0] load_addr_q;
  logic [DATA_W-1:0] load_wdata_q;
  logic [CHECK_W-1:0] load_wcheck_q;
  logic [WaitW-1:0] wait_q;
  logic ack_q;
  logic err_q;
  logic [AXI_DATA_W-1:0] rdata_q;

  logic decode;
  logic data_access;
  logic write_refused;
  logic write_issue;
  logic read_refused;
  logic read_issue;
  logic [DATA_W-1:0] item_data;
  logic [DATA_W-1:0] inject_data;

  // Request decode
  assign decode = state_q == StDecode;
  assign data_access = decode && data_sel_i;
  assign write_refused = data_access && op_we_q && (write_locked_i || !item_valid_i);
  assign write_issue = data_access && op_we_q && !write_refused;
  assign read_refused = data_access && !op_we_q && (read_locked_i || !item_valid_i);
  assign read_issue = data_access && !op_we_q && !read_refused;

  assign decode_o = decode;
  assign op_we_o = op_we_q;
  assign op_addr_o = op_addr_q;
  assign op_wdata_o = op_wdata_q;

  // Item and flip mask, cut to the item's width
  assign item_data = {wdata_hi_q, op_wdata_q} & item_mask_i;
  assign inject_data = {inject_hi_q, inject_lo_q} & item_mask_i;
  assign item_data_o = item_data;

  // Request sequencing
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
          if (req_i) begin
            op_we_q    <= we_i;
            op_addr_q  <= addr_i;
            op_wdata_q <= wdata_i;
            state_q    <= StDecode;
          end
        end

        StDecode: begin
          if (write_issue) begin
            item_addr_q    <= item_addr_q + 1'b1;
            inject_lo_q    <= '0;
            inject_hi_q    <= '0;
            inject_check_q <= '0;
            wait_q         <= WaitW'(WR_LAT);
            state_q        <= StLoadWrite;
          end else if (read_issue) begin
            wait_q  <= WaitW'(RD_LAT);
            state_q <= StLoadRead;
          end else begin
            ack_q   <= 1'b1;
            err_q   <= write_refused || read_refused || reg_err_i;
            rdata_q <= op_we_q ? '0 : reg_rdata_i;
            state_q <= StIdle;
            if (op_we_q) begin
              if (addr_sel_i) item_addr_q <= op_wdata_q[ITEM_ADDR_W-1:0];
              if (|wdata_sel_i) wdata_hi_q <= write_words(wdata_hi_q, wdata_sel_i, op_wdata_q);
              if (inject_sel_i[0]) inject_lo_q <= op_wdata_q;
              if (|inject_sel_i[NUM_WORDS-1:1]) begin
                inject_hi_q <= write_words(inject_hi_q, inject_sel_i[NUM_WORDS-1:1], op_wdata_q);
              end
              if (inject_check_sel_i) inject_check_q <= op_wdata_q[INJECT_CHECK_LSB+:CHECK_W];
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

        // Read-back after RD_LAT cycles
        StLoadRead: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == '0) begin
            ack_q       <= 1'b1;
            rdata_q     <= return_data_i[AXI_DATA_W-1:0];
            rdata_hi_q  <= return_data_i[DATA_W-1:AXI_DATA_W];
            rcheck_q    <= return_check_i;
            item_addr_q <= item_addr_q + 1'b1;
            state_q     <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign ack_o = ack_q;
  assign err_o = err_q;
  assign rdata_o = rdata_q;
  assign item_addr_o = item_addr_q;
  assign wdata_hi_o = wdata_hi_q;
  assign rdata_hi_o = rdata_hi_q;
  assign rcheck_o = rcheck_q;
  assign inject_lo_o = inject_lo_q;
  assign inject_hi_o = inject_hi_q;
  assign inject_check_o = inject_check_q;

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
      load_bank_q <= shadow_bank_i;
      if (write_issue || read_issue) begin
        load_addr_q <= item_addr_q;
      end
      if (write_issue) begin
        load_wdata_q  <= item_data ^ inject_data;
        load_wcheck_q <= item_check_i ^ (inject_check_q & check_mask_i);
      end
    end
  end

  assign load_wr_o = load_wr_q;
  assign load_rd_o = load_rd_q;
  assign load_bank_o = load_bank_q;
  assign load_addr_o = load_addr_q;
  assign load_wdata_o = load_wdata_q;
  assign load_wcheck_o = load_wcheck_q;

endmodule
