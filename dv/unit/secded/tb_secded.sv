// Self-check of the SECDED encoder and decoder at the item widths of both blocks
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

  localparam int unsigned CHECK_W_57 = ashl_pkg::secded_check_w(57);
  localparam int unsigned CHECK_W_192 = ashl_pkg::secded_check_w(192);

  logic [56:0] data_57;
  logic [CHECK_W_57-1:0] check_57;
  logic [56:0] rx_data_57;
  logic [CHECK_W_57-1:0] rx_check_57;
  logic [56:0] fixed_57;
  logic sbe_57;
  logic dbe_57;

  logic [191:0] data_192;
  logic [CHECK_W_192-1:0] check_192;
  logic [191:0] rx_data_192;
  logic [CHECK_W_192-1:0] rx_check_192;
  logic [191:0] fixed_192;
  logic sbe_192;
  logic dbe_192;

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

  ashl_secded_enc #(
      .DATA_W(57)
  ) u_enc_57 (
      .data_i (data_57),
      .check_o(check_57)
  );

  ashl_secded_dec #(
      .DATA_W(57)
  ) u_dec_57 (
      .data_i (rx_data_57),
      .check_i(rx_check_57),
      .data_o (fixed_57),
      .sbe_o  (sbe_57),
      .dbe_o  (dbe_57)
  );

  ashl_secded_enc #(
      .DATA_W(192)
  ) u_enc_192 (
      .data_i (data_192),
      .check_o(check_192)
  );

  ashl_secded_dec #(
      .DATA_W(192)
  ) u_dec_192 (
      .data_i (rx_data_192),
      .check_i(rx_check_192),
      .data_o (fixed_192),
      .sbe_o  (sbe_192),
      .dbe_o  (dbe_192)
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

  task automatic run_57(logic [56:0] data);
    logic [63:0] flip;
    data_57 = data;
    #1;
    expect_true(check_57 == CHECK_W_57'(secded_check_wide(256'(data), 57)), $sformatf(
                "enc57 %h", data));

    rx_data_57  = data;
    rx_check_57 = check_57;
    #1;
    expect_true(!sbe_57 && !dbe_57 && fixed_57 == data, $sformatf("clean57 %h", data));

    for (int a = 0; a < 64; a++) begin
      flip = 64'(1) << a;
      {rx_check_57, rx_data_57} = {check_57, data} ^ flip;
      #1;
      expect_true(sbe_57 && !dbe_57 && fixed_57 == data, $sformatf("single57 %h bit %0d", data, a));
    end

    for (int a = 0; a < 64; a++) begin
      for (int b = a + 1; b < 64; b++) begin
        flip = (64'(1) << a) | (64'(1) << b);
        {rx_check_57, rx_data_57} = {check_57, data} ^ flip;
        #1;
        expect_true(!sbe_57 && dbe_57, $sformatf("double57 %h bits %0d %0d", data, a, b));
      end
    end
  endtask

  task automatic run_192(logic [191:0] data);
    logic [200:0] flip;
    data_192 = data;
    #1;
    expect_true(check_192 == CHECK_W_192'(secded_check_wide(256'(data), 192)), $sformatf(
                "enc192 %h", data));

    rx_data_192  = data;
    rx_check_192 = check_192;
    #1;
    expect_true(!sbe_192 && !dbe_192 && fixed_192 == data, $sformatf("clean192 %h", data));

    for (int a = 0; a < 201; a++) begin
      flip = 201'(1) << a;
      {rx_check_192, rx_data_192} = {check_192, data} ^ flip;
      #1;
      expect_true(sbe_192 && !dbe_192 && fixed_192 == data, $sformatf(
                  "single192 %h bit %0d", data, a));
    end

    for (int a = 0; a < 201; a++) begin
      for (int b = a + 1; b < 201; b++) begin
        flip = (201'(1) << a) | (201'(1) << b);
        {rx_check_192, rx_data_192} = {check_192, data} ^ flip;
        #1;
        expect_true(!sbe_192 && dbe_192, $sformatf("double192 %h bits %0d %0d", data, a, b));
      end
    end
  endtask

  initial begin
    // Check widths of both blocks
    expect_true(ashl_pkg::secded_check_w(32) == 7, "check width 32");
    expect_true(ashl_pkg::secded_check_w(46) == 7, "check width 46");
    expect_true(CHECK_W_57 == 7, "check width 57");
    expect_true(CHECK_W_192 == 9, "check width 192");

    run_32('0);
    run_32('1);
    run_46('0);
    run_46('1);
    for (int n = 0; n < 8; n++) begin
      run_32($urandom());
      run_46({14'($urandom()), 32'($urandom())});
    end

    run_57('0);
    run_57('1);
    run_192('0);
    run_192('1);
    for (int n = 0; n < 8; n++) begin
      run_57({25'($urandom()), 32'($urandom())});
      run_192({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    end
    $display("secded: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "secded self-check failed");
    $finish;
  end

endmodule
