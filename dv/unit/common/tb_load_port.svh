// Checks and the item load port of the benches whose units hold model items

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL @%0d %s", cycle, what);
    end
  endfunction

  `include "tb_secded_reference.svh"

  // Bits to flip in a codeword for 0, 1 or 2 errors, always two draws
  function automatic logic [WORD_CW_W-1:0] error_flip(int unsigned bits);
    logic [WORD_CW_W-1:0] flip = '0;
    int unsigned a;
    int unsigned b;
    a = $urandom_range(WORD_CW_W - 1);
    b = (a + 1 + $urandom_range(WORD_CW_W - 2)) % WORD_CW_W;
    if (bits >= 1) flip[a] = 1'b1;
    if (bits >= 2) flip[b] = 1'b1;
    return flip;
  endfunction

  // Load port, read back on the bench's load_rdata and load_rcheck
  logic [LOAD_RD_LAT:0] read_expected;
  logic [LOAD_RD_LAT:0][WORD_CW_W-1:0] read_expected_cw;

  initial begin
    load_bus.wr_valid = 1'b0;
    load_bus.rd_valid = 1'b0;
    load_bus.bank = 1'b0;
    load_bus.addr = '0;
    load_bus.wdata = '0;
    load_bus.wcheck = '0;
    read_expected = '0;
  end

  task automatic load_write(logic bank, logic [ITEM_ADDR_W-1:0] addr, logic [ITEM_W-1:0] data,
                            logic [WORD_CW_W-1:0] flip);
    logic [WORD_CW_W-1:0] cw;
    cw = {secded_check(PAIR_W'(data)), data} ^ flip;
    @(negedge clk);
    load_bus.wr_valid = 1'b1;
    load_bus.bank = bank;
    load_bus.addr = addr;
    load_bus.wdata = {{(PAIR_W - ITEM_W) {1'b0}}, cw[ITEM_W-1:0]};
    load_bus.wcheck = cw[WORD_CW_W-1:ITEM_W];
    @(negedge clk);
    load_bus.wr_valid = 1'b0;
    load_bus.wdata = '1;
    load_bus.wcheck = '1;
  endtask

  // A unit that does not own the address must answer zero
  task automatic load_read(logic bank, logic [ITEM_ADDR_W-1:0] addr, logic owned,
                           logic [WORD_CW_W-1:0] cw);
    @(negedge clk);
    load_bus.rd_valid = 1'b1;
    load_bus.bank = bank;
    load_bus.addr = addr;
    read_expected[0] = 1'b1;
    read_expected_cw[0] = owned ? cw : '0;
    @(negedge clk);
    load_bus.rd_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    if (rst_ni) begin
      if (read_expected[LOAD_RD_LAT]) begin
        check(
            {load_rcheck, load_rdata} ==
              {read_expected_cw[LOAD_RD_LAT][WORD_CW_W-1:ITEM_W], 14'b0,
               read_expected_cw[LOAD_RD_LAT][ITEM_W-1:0]},
            $sformatf("read-back %h", {load_rcheck, load_rdata}));
      end else begin
        check(load_rdata == '0 && load_rcheck == '0, "read-back quiet");
      end
    end
  end

  always @(posedge clk) begin
    read_expected <= {read_expected[LOAD_RD_LAT-1:0], 1'b0};
    read_expected_cw <= {read_expected_cw[LOAD_RD_LAT-1:0], {WORD_CW_W{1'b0}}};
  end
