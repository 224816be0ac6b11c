// Assertions for the tree engines
module ashl_tree_chk
  import ashl_pkg::*;
#(
    parameter int unsigned STAGES = TREE_DEPTH + 1
) (
    input logic                    clk_i,
    input logic                    dp_rst_ni,
    input logic                    start,
    input logic                    issue_valid,
    input logic                    issue_busy_q,
    input logic [ TREE_SLOT_W-1:0] issue_slot,
    input logic                    issue_bank,
    input logic                    file_valid_i,
    input logic                    file_copy_i,
    input logic [NUM_FEATURES-1:0] file_wr_i,
    input logic                    level_valid [STAGES],
    input logic                    level_copy  [STAGES],
    input logic                    level_bank  [STAGES],
    input logic [  TREE_DEPTH-2:0] read_on,
    input logic                    load_wr_q,
    input logic                    load_rd_q,
    input logic                    load_bank_q,
    input logic                    sum_valid_o
);

  localparam logic [TREE_SLOT_W-1:0] LAST_SLOT = TREE_SLOT_W'(TREES_PER_ENGINE - 1);

  // Issue to class sum latency
  localparam int unsigned ENGINE_LAT = TREES_PER_ENGINE + TREE_DEPTH + 3;

  // Tree issue order
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    issue_valid && (issue_slot != LAST_SLOT) |=> issue_valid && (issue_slot == $past(
      issue_slot
  ) + 1'b1));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) start |-> !issue_busy_q);

  a_start_slot :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) start |-> issue_slot == '0);

  // Fixed sum latency
  logic [ENGINE_LAT-1:0] start_history;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      start_history <= '0;
    end else begin
      start_history <= {start_history[ENGINE_LAT-2:0], start};
    end
  end

  a_sum_timing :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    sum_valid_o == start_history[ENGINE_LAT-1]);

  // File copy load hazard
  for (genvar k = 0; k < TREE_DEPTH; k++) begin : g_copy
    a_copy_free :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      file_valid_i && (file_wr_i != '0) |-> !(level_valid[k] && (level_copy[k] == file_copy_i)));
  end

  // Load bus and token banks
  a_issue_port :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
    (load_wr_q || load_rd_q) |-> !(issue_valid && (issue_bank == load_bank_q)));

  for (genvar k = 0; k < TREE_DEPTH - 1; k++) begin : g_port
    a_level_port :
    assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      (load_wr_q || load_rd_q) |-> !(read_on[k] && (level_bank[k] == load_bank_q)));
  end

endmodule

bind ashl_tree_engine ashl_tree_chk u_tree_chk (
    .clk_i       (clk_i),
    .dp_rst_ni   (dp_rst_ni),
    .start       (start),
    .issue_valid (issue_valid),
    .issue_busy_q(issue_busy_q),
    .issue_slot  (issue_slot),
    .issue_bank  (issue_bank),
    .file_valid_i(file_valid_i),
    .file_copy_i (file_copy_i),
    .file_wr_i   (file_wr_i),
    .level_valid (level_valid),
    .level_copy  (level_copy),
    .level_bank  (level_bank),
    .read_on     (read_on),
    .load_wr_q   (load_wr_q),
    .load_rd_q   (load_rd_q),
    .load_bank_q (load_bank_q),
    .sum_valid_o (sum_valid_o)
);
