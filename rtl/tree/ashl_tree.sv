// Tree engine array. We register the load bus once and fan it out to the
// engines, each engine walks its trees over its feature file, and the
// class sums leave with the crossing context delayed to match.
module ashl_tree
  import ashl_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     dp_rst_ni,
          ashl_feature_file_if.tree feature_file,
          ashl_load_if.tree         load,
          ashl_engine_sum_if.src    engine_sums
);

  localparam int unsigned OFFSET_W = 11;
  localparam int unsigned ENGINE_FIELD_W = ITEM_ADDR_W - OFFSET_W;
  localparam int unsigned FIRST_ENGINE = int'(ITEM_ENGINE_BASE) / ITEM_ENGINE_STRIDE;
  localparam int unsigned GROUP = 6;
  localparam int unsigned GROUPS = (ENGINES + GROUP - 1) / GROUP;

  // File load to last sum
  localparam int unsigned CTX_DELAY = LAT_TREE;

  // Load bus entry
  logic                   load_wr_q;
  logic                   load_rd_q;
  logic                   load_bank_q;
  logic [ITEM_ADDR_W-1:0] load_addr_q;
  logic [     PAIR_W-1:0] load_wdata_q;
  logic [    CHECK_W-1:0] load_wcheck_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_wr_q <= 1'b0;
      load_rd_q <= 1'b0;
    end else begin
      load_wr_q <= load.wr_valid;
      load_rd_q <= load.rd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    load_bank_q   <= load.bank;
    load_addr_q   <= load.addr;
    load_wdata_q  <= load.wdata;
    load_wcheck_q <= load.wcheck;
  end

  // Tree engines
  logic [ENGINES-1:0]                              sum_valid;
  logic [ENGINES-1:0][NUM_CLASSES-1:0][ESUM_W-1:0] sum;
  logic [ENGINES-1:0]                              sum_sbe;
  logic [ENGINES-1:0]                              sum_dbe;
  logic [ENGINES-1:0][     PAIR_W-1:0]             engine_rdata;
  logic [ENGINES-1:0][    CHECK_W-1:0]             engine_rcheck;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    logic hit;

    assign hit = load_addr_q[ITEM_ADDR_W-1:OFFSET_W] == ENGINE_FIELD_W'(FIRST_ENGINE + e);

    ashl_tree_engine u_engine (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .dp_rst_ni    (dp_rst_ni),
        .file_valid_i (feature_file.valid),
        .file_beat_i  (feature_file.beat),
        .file_copy_i  (feature_file.copy),
        .file_bank_i  (feature_file.ctx.bank),
        .file_lane_a_i(feature_file.lane_a[e]),
        .file_lane_b_i(feature_file.lane_b[e]),
        .file_wr_i    (feature_file.wr[e]),
        .file_sel_b_i (feature_file.sel_b[e]),
        .file_zero_i  (feature_file.zero[e]),
        .windows_o    (feature_file.windows[e]),
        .load_wr_i    (load_wr_q && hit),
        .load_rd_i    (load_rd_q && hit),
        .load_bank_i  (load_bank_q),
        .load_offset_i(load_addr_q[OFFSET_W-1:0]),
        .load_wdata_i (load_wdata_q),
        .load_wcheck_i(load_wcheck_q),
        .load_rdata_o (engine_rdata[e]),
        .load_rcheck_o(engine_rcheck[e]),
        .sum_valid_o  (sum_valid[e]),
        .sum_o        (sum[e]),
        .sum_sbe_o    (sum_sbe[e]),
        .sum_dbe_o    (sum_dbe[e])
    );
  end

  // Read-back OR, two registered steps
  logic [GROUPS-1:0][ PAIR_W-1:0] group_rdata;
  logic [GROUPS-1:0][CHECK_W-1:0] group_rcheck;

  logic [GROUPS-1:0][ PAIR_W-1:0] group_rdata_d;
  logic [GROUPS-1:0][CHECK_W-1:0] group_rcheck_d;

  always_comb begin
    group_rdata_d  = '0;
    group_rcheck_d = '0;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      group_rdata_d[e/GROUP]  = group_rdata_d[e/GROUP] | engine_rdata[e];
      group_rcheck_d[e/GROUP] = group_rcheck_d[e/GROUP] | engine_rcheck[e];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_rdata  <= '0;
      group_rcheck <= '0;
    end else begin
      group_rdata  <= group_rdata_d;
      group_rcheck <= group_rcheck_d;
    end
  end

  logic [ PAIR_W-1:0] rdata_all;
  logic [CHECK_W-1:0] rcheck_all;

  always_comb begin
    rdata_all  = '0;
    rcheck_all = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      rdata_all  = rdata_all | group_rdata[g];
      rcheck_all = rcheck_all | group_rcheck[g];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load.rdata_tree  <= '0;
      load.rcheck_tree <= '0;
    end else begin
      load.rdata_tree  <= rdata_all;
      load.rcheck_tree <= rcheck_all;
    end
  end

  // Crossing context
  logic          ctx_valid[CTX_DELAY];
  crossing_ctx_t ctx_line [CTX_DELAY];

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      for (int unsigned i = 0; i < CTX_DELAY; i++) begin
        ctx_valid[i] <= 1'b0;
      end
    end else begin
      ctx_valid[0] <= feature_file.valid && feature_file.beat;
      for (int unsigned i = 1; i < CTX_DELAY; i++) begin
        ctx_valid[i] <= ctx_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_line[0] <= feature_file.ctx;
    for (int unsigned i = 1; i < CTX_DELAY; i++) begin
      ctx_line[i] <= ctx_line[i-1];
    end
  end

  // Engine sums and model errors
  logic          [ENGINES-1:0][NUM_CLASSES-1:0][ESUM_W-1:0] sum_q;
  logic                                                     sbe_q;
  logic                                                     dbe_q;
  crossing_ctx_t                                            ctx_out;

  always_ff @(posedge clk_i) begin
    sum_q <= sum;
    sbe_q <= |(sum_sbe & sum_valid);
    dbe_q <= |(sum_dbe & sum_valid);
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      engine_sums.valid <= 1'b0;
    end else begin
      engine_sums.valid <= ctx_valid[CTX_DELAY-1];
    end
  end

  always_comb begin
    ctx_out = ctx_line[CTX_DELAY-1];
    ctx_out.flags[FLAG_MODEL] = ctx_out.flags[FLAG_MODEL] || dbe_q;
    ctx_out.sbe = ctx_out.sbe || sbe_q;
  end

  always_ff @(posedge clk_i) begin
    engine_sums.ctx <= ctx_out;
    engine_sums.class_sum <= '0;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      engine_sums.class_sum[e] <= sum_q[e];
    end
  end

endmodule
