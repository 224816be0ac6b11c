// Lane error counters of a register block, one WC counter per lane and kind
// at REG_LANE_ERR + 16 * lane + 4 * kind
module ashl_reg_lane_err
  import ashl_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic [NUM_LANE_ERR_KINDS-1:0][NUM_LANES-1:0] event_i,
    input  logic                                         write_i,
    input  logic [        AXI_ADDR_W-1:0]                write_addr_i,
    input  logic [        AXI_ADDR_W-1:0]                read_addr_i,
    output logic [         COUNTER_W-1:0]                read_count_o
);

  logic [COUNTER_W-1:0] count[NUM_LANES][NUM_LANE_ERR_KINDS];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar kind = 0; kind < NUM_LANE_ERR_KINDS; kind++) begin : g_kind
      localparam logic [AXI_ADDR_W-1:0] Addr = REG_LANE_ERR + AXI_ADDR_W'(16 * lane + 4 * kind);

      ashl_reg_counter #(
          .WIDTH(COUNTER_W)
      ) u_count (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .amount_i(event_i[kind][lane]),
          .clear_i (write_i && write_addr_i == Addr),
          .count_o (count[lane][kind])
      );
    end
  end

  // Read-out, the page bits are decoded by the register block
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_ADDR_W-1:0] read_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_addr = read_addr_i;
  assign read_count_o = count[read_addr[7:4]][read_addr[3:2]];

endmodule
