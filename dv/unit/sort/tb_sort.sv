// Unit testbench of the unpacker and sorter
module tb_sort;
  import ashl_pkg::*;

  localparam int unsigned Seed = 32'h50f7_0001;
  localparam int unsigned RandomCrossings = 300;

  ashl_obj_if obj_bus ();
  ashl_load_if load_bus ();
  ashl_sorted_if sorted_bus ();

  `include "tb_datapath_bench.svh"

  // Unit under test
  ashl_sort u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .obj      (obj_bus),
      .load     (load_bus),
      .sorted   (sorted_bus)
  );

  logic [ PAIR_W-1:0] load_rdata;
  logic [CHECK_W-1:0] load_rcheck;

  assign load_rdata  = load_bus.rdata_sort;
  assign load_rcheck = load_bus.rcheck_sort;

  `include "tb_load_port.svh"

  // OBJ_THRESH item model
  logic [1:0][NUM_TYPES-1:0][ITEM_W-1:0] thresh_model;
  int unsigned thresh_errors[2][NUM_TYPES];

  task automatic set_thresh(logic bank, int unsigned t, logic [ITEM_W-1:0] value,
                            int unsigned bits);
    load_write(bank, ITEM_OBJ_THRESH + ITEM_ADDR_W'(t), value, error_flip(bits));
    thresh_model[bank][t]  = value;
    thresh_errors[bank][t] = bits;
  endtask

  // Crossings
  typedef struct {
    obj_t [NUM_TYPES-1:0][SLOTS_PER_TYPE-1:0] slot;
    crossing_ctx_t ctx;
  } crossing_t;

  typedef struct {
    int unsigned due;
    crossing_ctx_t ctx;
    obj_t [NUM_TYPES-1:0][TOP_N-1:0] top;
    logic [NUM_TYPES-1:0][SUM_W-1:0] pt_sum;
    logic [NUM_TYPES-1:0][COUNT_W-1:0] obj_count;
    bit totals_known;
  } expect_t;

  expect_t expected[$];
  int unsigned crossings_checked = 0;
  logic [XID_W-1:0] next_xid = '0;

  function automatic obj_t random_obj(int unsigned density, int unsigned pt_mode);
    obj_t o;
    o = obj_t'({$urandom(), $urandom()});
    o.valid = $urandom_range(99) < density;
    case (pt_mode)
      0: o.pt = PT_W'($urandom());
      1: o.pt = PT_W'($urandom_range(3));
      2: o.pt = ($urandom_range(1) != 0) ? '1 : '0;
      default: o.pt = PT_W'($urandom_range(40));
    endcase
    return o;
  endfunction

  function automatic expect_t reference(crossing_t x);
    expect_t e;
    int unsigned order[$];
    e.ctx = x.ctx;
    e.totals_known = 1'b1;
    e.ctx.flags[FLAG_MODEL] = x.ctx.flags[FLAG_MODEL];
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      if (thresh_errors[x.ctx.bank][t] == 1) e.ctx.sbe = 1'b1;
      if (thresh_errors[x.ctx.bank][t] >= 2) begin
        e.ctx.flags[FLAG_MODEL] = 1'b1;
        e.totals_known = 1'b0;
      end
    end
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      logic [PT_W-1:0] sum_thresh;
      logic [PT_W-1:0] count_thresh;
      sum_thresh   = thresh_model[x.ctx.bank][t][PT_W-1:0];
      count_thresh = thresh_model[x.ctx.bank][t][2*PT_W-1:PT_W];
      order.delete();
      e.pt_sum[t] = '0;
      e.obj_count[t] = '0;
      for (int unsigned s = 0; s < SLOTS_PER_TYPE; s++) begin
        if (x.slot[t][s].valid) begin
          order.push_back(s);
          if (x.slot[t][s].pt > sum_thresh) e.pt_sum[t] += SUM_W'(x.slot[t][s].pt);
          if (x.slot[t][s].pt > count_thresh) e.obj_count[t] += 1'b1;
        end
      end
      // Plain insertion sort, pT down, then slot up
      for (int i = 1; i < order.size(); i++) begin
        for (int j = i; j > 0; j--) begin
          int unsigned a = order[j-1];
          int unsigned b = order[j];
          if (x.slot[t][b].pt > x.slot[t][a].pt ||
              (x.slot[t][b].pt == x.slot[t][a].pt && b < a)) begin
            order[j-1] = b;
            order[j]   = a;
          end
        end
      end
      for (int unsigned r = 0; r < TOP_N; r++) begin
        e.top[t][r] = (r < order.size()) ? x.slot[t][order[r]] : '0;
      end
    end
    return e;
  endfunction

  function automatic crossing_t make_crossing(int unsigned density, int unsigned pt_mode);
    crossing_t x;
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      for (int unsigned s = 0; s < SLOTS_PER_TYPE; s++) begin
        x.slot[t][s] = random_obj(density, pt_mode);
      end
    end
    x.ctx.xid = next_xid;
    x.ctx.bank = 1'($urandom());
    x.ctx.flags = FLAG_W'($urandom()) & 8'h07;
    x.ctx.sbe = 1'($urandom());
    next_xid = next_xid + 1'b1;
    return x;
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      obj_bus.valid = 1'b0;
      obj_bus.sof   = 1'b0;
      obj_bus.eof   = 1'b0;
      obj_bus.obj   = {NUM_LANES{obj_t'({$urandom(), $urandom()})}};
    end
  endtask

  // The beats before the last carry a different context, which must not leak out
  task automatic drive(crossing_t x, int unsigned abort_after);
    expect_t e;
    for (int unsigned w = 0; w < FRAME_WORDS; w++) begin
      @(negedge clk);
      if (w == abort_after) begin
        obj_bus.valid = 1'b0;
        obj_bus.sof   = 1'b0;
        obj_bus.eof   = 1'b0;
        return;
      end
      obj_bus.valid = 1'b1;
      obj_bus.sof   = w == 0;
      obj_bus.eof   = w == FRAME_WORDS - 1;
      obj_bus.word  = WORD_IDX_W'(w);
      obj_bus.ctx   = x.ctx;
      if (w != FRAME_WORDS - 1) begin
        obj_bus.ctx.flags = ~x.ctx.flags;
        obj_bus.ctx.sbe   = !x.ctx.sbe;
      end
      for (int unsigned t = 0; t < NUM_TYPES; t++) begin
        for (int unsigned k = 0; k < LANES_PER_TYPE; k++) begin
          obj_bus.obj[t*LANES_PER_TYPE+k] = x.slot[t][w*LANES_PER_TYPE+k];
        end
      end
    end
    e = reference(x);
    e.due = cycle + LAT_SORT;
    expected.push_back(e);
  endtask

  // Output monitor
  always @(negedge clk) begin
    if (rst_ni && dp_rst_ni) begin
      if (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t e;
        logic [NUM_TYPES-1:0][SUM_W-1:0] got_sum;
        logic [NUM_TYPES-1:0][COUNT_W-1:0] got_count;
        e = expected.pop_front();
        got_sum = sorted_bus.sum;
        got_count = sorted_bus.count;
        crossings_checked++;
        check(sorted_bus.valid, $sformatf("xid %0d valid at %0d", e.ctx.xid, e.due));
        check(sorted_bus.ctx == e.ctx, $sformatf(
              "xid %0d ctx %h want %h", e.ctx.xid, sorted_bus.ctx, e.ctx));
        for (int unsigned t = 0; t < NUM_TYPES; t++) begin
          for (int unsigned r = 0; r < TOP_N; r++) begin
            check(sorted_bus.top[t][r] == e.top[t][r], $sformatf(
                  "xid %0d type %0d rank %0d got %h want %h",
                  e.ctx.xid,
                  t,
                  r,
                  sorted_bus.top[t][r],
                  e.top[t][r]
                  ));
          end
          if (e.totals_known) begin
            check(got_sum[t] == e.pt_sum[t], $sformatf(
                  "xid %0d type %0d sum %0d want %0d", e.ctx.xid, t, got_sum[t], e.pt_sum[t]));
            check(got_count[t] == e.obj_count[t], $sformatf(
                  "xid %0d type %0d count %0d want %0d", e.ctx.xid, t, got_count[t], e.obj_count[t]
                  ));
          end
        end
      end else begin
        check(!sorted_bus.valid, "valid without a crossing due");
      end
    end
  end

  // Crossing patterns
  function automatic crossing_t all_ties();
    crossing_t x = make_crossing(100, 0);
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      for (int unsigned s = 0; s < SLOTS_PER_TYPE; s++) x.slot[t][s].pt = PT_W'(1000 + t);
    end
    return x;
  endfunction

  // pT rising with the slot, so every word displaces the whole list
  function automatic crossing_t rising();
    crossing_t x = make_crossing(100, 0);
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      for (int unsigned s = 0; s < SLOTS_PER_TYPE; s++) x.slot[t][s].pt = PT_W'(s * 10 + t);
    end
    return x;
  endfunction

  function automatic crossing_t extremes();
    crossing_t x = make_crossing(30, 2);
    x.slot[0][43].valid = 1'b1;
    x.slot[0][43].pt = '1;
    x.slot[1][0].valid = 1'b1;
    x.slot[1][0].pt = '0;
    return x;
  endfunction

  function automatic crossing_t one_word(int unsigned w);
    crossing_t x = make_crossing(0, 0);
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      for (int unsigned k = 0; k < LANES_PER_TYPE; k++) begin
        x.slot[t][w*LANES_PER_TYPE+k].valid = 1'b1;
      end
    end
    return x;
  endfunction

  task automatic random_thresholds();
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned t = 0; t < NUM_TYPES; t++) begin
        logic [ITEM_W-1:0] value;
        case ($urandom_range(
            4
        ))
          0: value = '0;
          1: value = '1;
          2: value = {16'($urandom_range(3)), 16'($urandom_range(3))};
          default: value = $urandom();
        endcase
        set_thresh(1'(b), t, value, 0);
      end
    end
  endtask

  task automatic wait_drained();
    idle(1);
    while (expected.size() > 0) idle(1);
    idle(2);
  endtask

  initial begin
    void'($urandom(Seed));
    start_bench();

    // Threshold items
    random_thresholds();
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned t = 0; t < NUM_TYPES; t++) begin
        load_read(1'(b), ITEM_OBJ_THRESH + ITEM_ADDR_W'(t), 1'b1, {
                  secded_check(PAIR_W'(thresh_model[b][t])), thresh_model[b][t]});
      end
    end
    load_read(1'b0, ITEM_BASE, 1'b0, '0);
    load_read(1'b1, ITEM_FEATDEF + 16'h7F, 1'b0, '0);
    idle(8);

    // Directed crossings
    drive(make_crossing(0, 0), FRAME_WORDS);
    drive(make_crossing(100, 0), FRAME_WORDS);
    drive(all_ties(), FRAME_WORDS);
    drive(rising(), FRAME_WORDS);
    drive(extremes(), FRAME_WORDS);
    drive(make_crossing(7, 0), FRAME_WORDS);
    drive(make_crossing(50, 1), FRAME_WORDS);
    drive(make_crossing(100, 2), FRAME_WORDS);
    for (int unsigned w = 0; w < FRAME_WORDS; w++) drive(one_word(w), FRAME_WORDS);
    idle(1);
    drive(make_crossing(60, 3), FRAME_WORDS);
    idle(3);
    drive(make_crossing(60, 0), FRAME_WORDS);
    wait_drained();

    // Random crossings
    for (int unsigned i = 0; i < RandomCrossings; i++) begin
      automatic int unsigned pick = $urandom_range(9);
      if (i % 50 == 49) begin
        wait_drained();
        random_thresholds();
      end
      if (pick == 0) drive(all_ties(), FRAME_WORDS);
      else if (pick == 1) drive(rising(), FRAME_WORDS);
      else drive(make_crossing($urandom_range(100), $urandom_range(3)), FRAME_WORDS);
      if ($urandom_range(9) == 0) idle($urandom_range(1, 12));
    end
    wait_drained();

    // Corrected and uncorrectable words
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned bits = 1; bits <= 2; bits++) begin
        automatic int unsigned t = $urandom_range(NUM_TYPES - 1);
        set_thresh(1'(b), t, $urandom(), bits);
        drive(make_crossing(80, 0), FRAME_WORDS);
        drive(make_crossing(80, 0), FRAME_WORDS);
        wait_drained();
        set_thresh(1'(b), t, $urandom(), 0);
      end
    end
    drive(make_crossing(80, 0), FRAME_WORDS);
    wait_drained();

    // Soft reset mid-crossing
    drive(make_crossing(90, 0), 6);
    dp_rst_ni = 1'b0;
    idle(3);
    dp_rst_ni = 1'b1;
    drive(make_crossing(90, 0), FRAME_WORDS);
    expected.delete();
    idle(2);
    dp_rst_ni = 1'b0;
    idle(2);
    dp_rst_ni = 1'b1;
    idle(8);
    drive(make_crossing(90, 0), FRAME_WORDS);
    drive(make_crossing(90, 0), FRAME_WORDS);
    wait_drained();

    check(crossings_checked > RandomCrossings, $sformatf("crossings checked %0d", crossings_checked
          ));
    $display("sort: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sort: FAILED");
    $finish;
  end

endmodule
