// Cascade testbench with two chips back to back, or chip a against a partner model
module tb_casc_top;
  import ashl_pkg::*;
  import tb_pkg::*;
  import tb_casc_pkg::*;

  logic clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) now_cycle++;

  // Chip b gets no clock when chip a faces the partner model
  bit   pair = 1'b1;
  logic clk_b;
  assign clk_b = clk & pair;

  tb_bdt_if bus_a (.clk_i(clk));
  tb_bdt_if bus_b (.clk_i(clk));
  tb_casc_if casc_a (.clk_i(clk));
  tb_casc_if casc_b (.clk_i(clk));
  tb_casc_if casc_partner (.clk_i(clk));

  // Both chips see the same links and marker
  assign bus_b.link_data_i  = bus_a.link_data_i;
  assign bus_b.link_valid_i = bus_a.link_valid_i;
  assign bus_b.link_sof_i   = bus_a.link_sof_i;
  assign bus_b.marker_i     = bus_a.marker_i;
  assign bus_b.marker_xid_i = bus_a.marker_xid_i;

  // Register stages between the chips
  int                stages_ab = 0;
  int                stages_ba = 0;
  logic              valid_ab      [1:CASC_STAGES_MAX];
  logic [CASC_W-1:0] data_ab       [1:CASC_STAGES_MAX];
  logic              valid_ba      [1:CASC_STAGES_MAX];
  logic [CASC_W-1:0] data_ba       [1:CASC_STAGES_MAX];

  initial
    for (int i = 1; i <= CASC_STAGES_MAX; i++) begin
      valid_ab[i] = 1'b0;
      data_ab[i]  = '0;
      valid_ba[i] = 1'b0;
      data_ba[i]  = '0;
    end

  always @(posedge clk) begin
    for (int i = CASC_STAGES_MAX; i >= 2; i--) begin
      valid_ab[i] <= valid_ab[i-1];
      data_ab[i]  <= data_ab[i-1];
      valid_ba[i] <= valid_ba[i-1];
      data_ba[i]  <= data_ba[i-1];
    end
    valid_ab[1] <= casc_a.out_valid;
    data_ab[1]  <= casc_a.out_data;
    valid_ba[1] <= casc_b.out_valid;
    data_ba[1]  <= casc_b.out_data;
  end

  assign casc_b.in_valid = (stages_ab == 0) ? casc_a.out_valid : valid_ab[stages_ab];
  assign casc_b.in_data = (stages_ab == 0) ? casc_a.out_data : data_ab[stages_ab];
  assign casc_a.in_valid = !pair ? casc_partner.in_valid :
      (stages_ba == 0) ? casc_b.out_valid : valid_ba[stages_ba];
  assign casc_a.in_data = !pair ? casc_partner.in_data :
      (stages_ba == 0) ? casc_b.out_data : data_ba[stages_ba];

  tb_casc_dut chip_a (
      .clk_i(clk),
      .bus  (bus_a),
      .casc (casc_a)
  );

  tb_casc_dut chip_b (
      .clk_i(clk_b),
      .bus  (bus_b),
      .casc (casc_b)
  );

  tb_casc_env env;

  initial begin
    bus_a.rst_ni = 1'b0;
    bus_b.rst_ni = 1'b0;
    casc_partner.in_valid = 1'b0;
    casc_partner.in_data = '0;
    env = new(bus_a, bus_b, casc_a, casc_b, casc_partner, open_case());
    if (!env.load()) finish_case();
    pair = env.pair;
    stages_ab = env.stages_ab;
    stages_ba = env.stages_ba;
    env.run_case(bus_a);
  end

endmodule
