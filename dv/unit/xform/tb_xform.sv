// Unit testbench of the output transform, driven from vectors made by the reference model
module tb_xform;
  import ashl_pkg::*;

  localparam int unsigned LOG_RANGE_CODE = 8191;
  localparam real ERROR_LIMIT = 1.0 / 1024.0;

  typedef struct {
    longint unsigned issued;
    logic [XID_W-1:0] xid;
    logic bank;
    logic [GEN_W-1:0] gen;
    logic [FLAG_W-1:0] flags;
    logic [FLAG_W-1:0] mask;
    logic sbe;
    logic check_out;
    logic sweep;
    logic [NUM_CLASSES-1:0][OUT_W-1:0] out;
    logic [NUM_CLASSES-1:0][SCORE_W-1:0] score;
  } expect_t;

  typedef struct {
    longint unsigned due;
    logic owned;
    logic [ITEM_W-1:0] data;
    logic [CHECK_W-1:0] check;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned previous_issue = 0;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors_shown = 0;

  ashl_score_if score ();
  ashl_load_if load ();
  ashl_xform_out_if xform_out ();

  logic [ITEM_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;

  expect_t pending[$];
  read_t reads[$];
  logic [ITEM_W+CHECK_W-1:0] written[logic [ITEM_ADDR_W:0]];
  logic [OUT_W-1:0] sweep_out[int];

  ashl_xform u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dp_rst_ni(dp_rst_n),
      .score    (score),
      .load     (load),
      .xform_out(xform_out)
  );

  // Check bits the model store would add
  ashl_secded_enc #(
      .DATA_W(ITEM_W)
  ) u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    failed++;
    if (errors_shown < 20) begin
      $display("xform: FAIL at cycle %0d: %s", cycle, text);
      errors_shown++;
    end
  endfunction

  // Idle cycles carry random data so nothing can lean on held values
  task automatic quiet();
    score.valid = 1'b0;
    score.ctx = crossing_ctx_t'({$urandom, $urandom});
    score.gen = GEN_W'($urandom);
    score.score = {$urandom, $urandom};
    load.wr_valid = 1'b0;
    load.rd_valid = 1'b0;
    load.bank = 1'($urandom);
    load.addr = ITEM_ADDR_W'($urandom);
    load.wdata = PAIR_W'({$urandom, $urandom});
    load.wcheck = CHECK_W'($urandom);
  endtask

  // Output scoreboard, sampled between edges
  always @(negedge clk) begin
    if (dp_rst_n && xform_out.valid) begin
      if (pending.size() == 0) begin
        fail($sformatf("output xid %03x with no crossing expected", xform_out.ctx.xid));
      end else begin
        expect_t e;
        logic ok;
        e  = pending.pop_front();
        ok = 1'b1;
        if (cycle - e.issued != 64'(LAT_XFORM)) begin
          fail($sformatf("xid %03x after %0d cycles", e.xid, cycle - e.issued));
          ok = 1'b0;
        end
        if (xform_out.ctx.xid != e.xid || xform_out.ctx.bank != e.bank || xform_out.gen != e.gen) begin
          fail($sformatf(
               "xid %03x bank %0d gen %04x, expected %03x %0d %04x",
               xform_out.ctx.xid,
               xform_out.ctx.bank,
               xform_out.gen,
               e.xid,
               e.bank,
               e.gen
               ));
          ok = 1'b0;
        end
        if ((xform_out.ctx.flags & e.mask) != (e.flags & e.mask) || xform_out.ctx.sbe != e.sbe) begin
          fail($sformatf(
               "xid %03x flags %02x sbe %0d, expected %02x %0d",
               e.xid,
               xform_out.ctx.flags,
               xform_out.ctx.sbe,
               e.flags,
               e.sbe
               ));
          ok = 1'b0;
        end
        if (e.check_out && (xform_out.out != e.out || xform_out.score != e.score)) begin
          fail($sformatf(
               "xid %03x out %h score %h, expected %h %h",
               e.xid,
               xform_out.out,
               xform_out.score,
               e.out,
               e.score
               ));
          ok = 1'b0;
        end
        if (e.sweep) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            sweep_out[int'($signed(e.score[c]))] = xform_out.out[c];
          end
        end
        if (ok) passed++;
      end
    end
  end

  // Read-back checker
  always @(negedge clk) begin
    if (rst_n) begin
      if (reads.size() != 0 && reads[0].due == cycle) begin
        read_t r;
        r = reads.pop_front();
        if (load.rdata_xform != PAIR_W'(r.data) || load.rcheck_xform != r.check) begin
          fail($sformatf(
               "read-back %h %h, expected %h %h",
               load.rdata_xform,
               load.rcheck_xform,
               r.data,
               r.check
               ));
        end else begin
          passed++;
        end
      end else if (load.rdata_xform != '0 || load.rcheck_xform != '0) begin
        fail($sformatf("read-back data %h %h with no read due", load.rdata_xform, load.rcheck_xform
             ));
      end
    end
  end

  // Order-4 logistic accuracy
  task automatic check_accuracy(string path);
    int fd;
    int code;
    logic [63:0] bits;
    real worst;
    real error;
    int worst_code;
    logic [OUT_W-1:0] high;
    logic [OUT_W-1:0] low;
    logic flat;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    worst = 0.0;
    worst_code = 0;
    while ($fscanf(
        fd, "%h %h\n", code, bits
    ) == 2) begin
      code = int'($signed(16'(code)));
      if (!sweep_out.exists(code)) begin
        fail($sformatf("no sweep output for code %0d", code));
        break;
      end
      if (code > -int'(LOG_RANGE_CODE) - 1 && code < int'(LOG_RANGE_CODE) + 1) begin
        error = real'(sweep_out[code]) / 65536.0 - $bitstoreal(bits);
        if (error < 0.0) error = -error;
        if (error > worst) begin
          worst = error;
          worst_code = code;
        end
      end
    end
    $fclose(fd);

    $display("xform: order-4 logistic max error %.3e (%.3f x 2**-10) at code %0d over |x| < 8",
             worst, worst * 1024.0, worst_code);
    if (worst <= ERROR_LIMIT) passed++;
    else fail("logistic error above 2**-10");

    flat = 1'b1;
    high = sweep_out[LOG_RANGE_CODE];
    low  = sweep_out[-LOG_RANGE_CODE];
    for (int c = LOG_RANGE_CODE; c < 32768; c++) begin
      if (sweep_out[c] != high || sweep_out[-c] != low) flat = 1'b0;
    end
    if (sweep_out[-32768] != low) flat = 1'b0;
    $display("xform: output beyond the range is %04x above and %04x below, constant %0d", high,
             low, flat);
    if (flat) passed++;
    else fail("logistic output not constant beyond the range");
  endtask

  // Stimulus
  initial begin
    string folder;
    string line;
    string path;
    int fd;
    int status;
    logic first_crossing;

    if (!$value$plusargs("vectors=%s", folder)) folder = "build/xform";
    if (!$test$plusargs("no_gen")) begin
      status = $system({"python3 dv/unit/xform/xform_vectors.py ", folder});
      if (status != 0) begin
        $display("xform: 0 passed, 1 failed (vector generation)");
        $finish;
      end
    end
    path = {folder, "/vectors.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("xform: 0 passed, 1 failed (cannot open %s)", path);
      $finish;
    end

    quiet();
    score.exact_sum = '0;
    enc_data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    dp_rst_n = 1'b1;
    first_crossing = 1'b1;
    previous_issue = 0;

    while ($fgets(
        line, fd
    ) > 0) begin
      byte kind;
      kind = line[0];
      @(negedge clk);
      quiet();
      case (kind)
        "W": begin
          int bank;
          logic [ITEM_ADDR_W-1:0] addr;
          logic [ITEM_W-1:0] data;
          logic [ITEM_W-1:0] flip_data;
          logic [CHECK_W-1:0] flip_check;
          void'($sscanf(line, "W %d %h %h %h %h", bank, addr, data, flip_data, flip_check));
          enc_data = data;
          #0;
          load.wr_valid = 1'b1;
          load.bank = bank[0];
          load.addr = addr;
          load.wdata = {(PAIR_W - ITEM_W)'($urandom), data ^ flip_data};
          load.wcheck = enc_check ^ flip_check;
          written[{bank[0], addr}] = {enc_check ^ flip_check, data ^ flip_data};
        end
        "R": begin
          int bank;
          int owned;
          logic [ITEM_ADDR_W-1:0] addr;
          read_t r;
          void'($sscanf(line, "R %d %h %d", bank, addr, owned));
          load.rd_valid = 1'b1;
          load.bank = bank[0];
          load.addr = addr;
          r.due = cycle + 64'(LOAD_RD_LAT);
          r.owned = owned[0];
          {r.check, r.data} = owned != 0 ? written[{bank[0], addr}] : '0;
          reads.push_back(r);
        end
        "I": begin
          int count;
          void'($sscanf(line, "I %d", count));
          repeat (count - 1) @(negedge clk);
        end
        "D": begin
          int count;
          void'($sscanf(line, "D %d", count));
          dp_rst_n = 1'b0;
          repeat (count - 1) @(negedge clk);
          @(negedge clk);
          dp_rst_n = 1'b1;
        end
        "X", "S", "Z": begin
          expect_t e;
          int bank;
          int xid;
          int flags;
          int sbe;
          int gen;
          int mask;
          int check_out;
          int exp_flags;
          int exp_sbe;
          int s[4];
          int o[4];
          int q[4];
          void'($sscanf(
              line.substr(
                  2, line.len() - 1
              ),
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              bank,
              xid,
              flags,
              sbe,
              gen,
              s[0],
              s[1],
              s[2],
              s[3],
              exp_flags,
              mask,
              exp_sbe,
              check_out,
              o[0],
              o[1],
              o[2],
              o[3],
              q[0],
              q[1],
              q[2],
              q[3]
          ));
          while (!first_crossing && cycle < previous_issue + 64'(SLOT_CYCLES)) @(negedge clk);
          first_crossing = 1'b0;
          previous_issue = cycle;
          score.valid = 1'b1;
          score.ctx.xid = XID_W'(xid);
          score.ctx.bank = bank[0];
          score.ctx.flags = FLAG_W'(flags);
          score.ctx.sbe = sbe[0];
          score.gen = GEN_W'(gen);
          for (int c = 0; c < NUM_CLASSES; c++) begin
            score.score[c] = SCORE_W'(s[c]);
            score.exact_sum[c] = XSUM_W'($signed(SCORE_W'(s[c])));
          end
          if (kind != "Z") begin
            e.issued = cycle;
            e.xid = XID_W'(xid);
            e.bank = bank[0];
            e.gen = GEN_W'(gen);
            e.flags = FLAG_W'(exp_flags);
            e.mask = FLAG_W'(mask);
            e.sbe = exp_sbe[0];
            e.check_out = check_out[0];
            e.sweep = kind == "S";
            for (int c = 0; c < NUM_CLASSES; c++) begin
              e.out[c]   = OUT_W'(o[c]);
              e.score[c] = SCORE_W'(q[c]);
            end
            pending.push_back(e);
          end
        end
        default: ;
      endcase
    end
    $fclose(fd);

    @(negedge clk);
    quiet();
    repeat (LAT_XFORM + 8) @(negedge clk);
    if (pending.size() != 0) fail($sformatf("%0d crossings never came out", pending.size()));
    if (reads.size() != 0) fail($sformatf("%0d reads never returned", reads.size()));

    check_accuracy({folder, "/logistic_ref.txt"});

    $display("xform: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "xform: failures");
    $finish;
  end

endmodule
