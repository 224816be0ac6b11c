// Assertions for the rate counters
module ashl_mon_rate_chk
  import ashl_pkg::*;
#(
    parameter int unsigned COUNTS = 19
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [COUNTS-1:0][RATE_W-1:0] live_i,
    input logic [RATE_W-1:0]             elapsed_i,
    input logic [RATE_W-1:0]             interval_i,
    input logic                          done_i,
    input logic                          counting_i,
    input logic                          write_i,
    input logic                          soft_reset_start_i
);

  // Interval position and counts
  a_elapsed_below_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      interval_i != '0 |-> elapsed_i < interval_i);

  for (genvar k = 0; k < COUNTS; k++) begin : g_count
    a_count_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_i[k] <= elapsed_i);
  end

  a_done_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> counting_i);

  // Release at soft reset
  a_restart_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_reset_start_i && counting_i && !done_i && !write_i |=> elapsed_i == RATE_W'(1));

  a_restart_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_reset_start_i && !counting_i |=> elapsed_i == '0);

endmodule

bind ashl_mon_rate ashl_mon_rate_chk #(
    .COUNTS(NumCounts)
) u_rate_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .live_i            (live_q),
    .elapsed_i         (elapsed_q),
    .interval_i        (interval_q),
    .done_i            (done_o),
    .counting_i        (counting),
    .write_i           (interval_write),
    .soft_reset_start_i(soft_reset_start)
);
