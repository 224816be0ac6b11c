// Self-check of the SECDED encoder and decoder at both item widths
module tb_secded;

  int unsigned passed = 0;
  int unsigned failed = 0;

  logic [31:0] data_32;
  logic [ashl_pkg::CHECK_W-1:0] check_32;
  logic [31:0] rx_data_32;
  logic [ashl_pkg::CHECK_W-1:0] rx_check_32;
  logic [31:0] fixed_32;
  logic sbe_32;
  logic dbe_32;

  logic [45:0] data_46;
  logic [ashl_pkg::CHECK_W-1:0] check_46;
  logic [45:0] rx_data_46;
  logic [ashl_pkg::CHECK_W-1:0] rx_check_46;
  logic [45:0] fixed_46;
  logic sbe_46;
  logic dbe_46;

  ashl_secded_enc #(
      .DATA_W(32)
  ) u_enc_32 (
      .data_i (data_32),
      .check_o(check_32)
  );

  ashl_secded_dec #(
      .DATA_W(32)
  ) u_dec_32 (
      .data_i (rx_data_32),
      .check_i(rx_check_32),
      .data_o (fixed_32),
      .sbe_o  (sbe_32),
      .dbe_o  (dbe_32)
  );

  ashl_secded_enc #(
      .DATA_W(46)
  ) u_enc_46 (
      .data_i (data_46),
      .check_o(check_46)
  );

  ashl_secded_dec #(
      .DATA_W(46)
  ) u_dec_46 (
      .data_i (rx_data_46),
      .check_i(rx_check_46),
      .data_o (fixed_46),
      .sbe_o  (sbe_46),
      .dbe_o  (dbe_46)
  );

  `include "tb_secded_reference.svh"

  task automatic expect_true(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 10) $display("FAIL %s", what);
    end
  endtask

  task automatic run_32(logic [31:0] data);
    logic [38:0] flip;
    data_32 = data;
    #1;
    expect_true(check_32 == secded_check(46'(data), 32), $sformatf("enc32 %h", data));

    rx_data_32  = data;
    rx_check_32 = check_32;
    #1;
    expect_true(!sbe_32 && !dbe_32 && fixed_32 == data, $sformatf("clean32 %h", data));

    for (int a = 0; a < 39; a++) begin
      flip = 39'(1) << a;
      {rx_check_32, rx_data_32} = {check_32, data} ^ flip;
      #1;
      expect_true(sbe_32 && !dbe_32 && fixed_32 == data, $sformatf("single32 %h bit %0d", data, a));
    end

    for (int a = 0; a < 39; a++) begin
      for (int b = a + 1; b < 39; b++) begin
        flip = (39'(1) << a) | (39'(1) << b);
        {rx_check_32, rx_data_32} = {check_32, data} ^ flip;
        #1;
        expect_true(!sbe_32 && dbe_32, $sformatf("double32 %h bits %0d %0d", data, a, b));
      end
    end
  endtask

  task automatic run_46(logic [45:0] data);
    logic [52:0] flip;
    data_46 = data;
    #1;
    expect_true(check_46 == secded_check(data, 46), $sformatf("enc46 %h", data));

    rx_data_46  = data;
    rx_check_46 = check_46;
    #1;
    expect_true(!sbe_46 && !dbe_46 && fixed_46 == data, $sformatf("clean46 %h", data));

    for (int a = 0; a < 53; a++) begin
      flip = 53'(1) << a;
      {rx_check_46, rx_data_46} = {check_46, data} ^ flip;
      #1;
      expect_true(sbe_46 && !dbe_46 && fixed_46 == data, $sformatf("single46 %h bit %0d", data, a));
    end

    for (int a = 0; a < 53; a++) begin
      for (int b = a + 1; b < 53; b++) begin
        flip = (53'(1) << a) | (53'(1) << b);
        {rx_check_46, rx_data_46} = {check_46, data} ^ flip;
        #1;
        expect_true(!sbe_46 && dbe_46, $sformatf("double46 %h bits %0d %0d", data, a, b));
      end
    end
  endtask

  initial begin
    run_32('0);
    run_32('1);
    run_46('0);
    run_46('1);
    for (int n = 0; n < 8; n++) begin
      run_32($urandom());
      run_46({14'($urandom()), 32'($urandom())});
    end
    $display("secded: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "secded self-check failed");
    $finish;
  end

endmodule
