// Load bus driving and read-back checks of the track unit benches

  typedef struct {
    longint unsigned due;
    logic [LOAD_DATA_W-1:0] data;
    logic [LOAD_CHECK_W-1:0] check;
  } read_t;

  read_t reads[$];
  longint unsigned busy_until[2] = '{0, 0};
  longint unsigned ready_at[2] = '{0, 0};

  // Idle cycles carry junk on the load bus
  task automatic quiet_load();
    load.request.wr_valid = 1'b0;
    load.request.rd_valid = 1'b0;
    load.request.bank = 1'($urandom);
    load.request.addr = 16'($urandom);
    load.request.wdata = {6{$urandom}};
    load.request.wcheck = LOAD_CHECK_W'($urandom);
  endtask

  // Read-back checker
  always @(negedge clk) begin
    if (started && rst_n) begin
      if (reads.size() != 0 && reads[0].due == cycle) begin
        read_t r;
        r = reads.pop_front();
        check(read_data == r.data && read_check == r.check,
              $sformatf("read-back %h %h, expected %h %h", read_data, read_check, r.data,
                        r.check));
        progress = cycle;
      end else if (read_data != '0 || read_check != '0) begin
        check(1'b0, $sformatf("read-back data %h %h with no read due", read_data, read_check));
      end
    end
  end

  task automatic wait_bank(int unsigned bank, bit loaded);
    while (cycle <= busy_until[bank] || (loaded && cycle < ready_at[bank])) next_cycle();
  endtask

  task automatic do_write();
    int unsigned bank;
    logic [ashl_pkg::ITEM_ADDR_W-1:0] addr;
    logic [LOAD_DATA_W-1:0] data;
    logic [LOAD_CHECK_W-1:0] check_bits;
    void'($fscanf(fd, "%h %h %h %h", bank, addr, data, check_bits));
    wait_bank(bank, 1'b0);
    load.request.wr_valid = 1'b1;
    load.request.bank = bank[0];
    load.request.addr = addr;
    load.request.wdata = data;
    load.request.wcheck = check_bits;
    ready_at[bank] = cycle + 64'(LOAD_WR_LAT + 1);
  endtask

  task automatic do_read();
    int unsigned bank;
    logic [ashl_pkg::ITEM_ADDR_W-1:0] addr;
    read_t r;
    void'($fscanf(fd, "%h %h %h %h", bank, addr, r.data, r.check));
    wait_bank(bank, 1'b1);
    load.request.rd_valid = 1'b1;
    load.request.bank = bank[0];
    load.request.addr = addr;
    r.due = cycle + 64'(LOAD_RD_LAT);
    reads.push_back(r);
    // A read-back is a load too, so no crossing of its bank starts before it has returned
    if (ready_at[bank] <= r.due) ready_at[bank] = r.due + 1;
  endtask
