// Unit testbench of the feature former
module tb_feat;
  import ashl_pkg::*;

  localparam int unsigned Seed = 32'hfea7_0001;
  localparam int unsigned RandomCrossings = 200;
  localparam int unsigned NumItems = 2 * NUM_FEATURES;

  ashl_obj_if obj_bus ();
  ashl_sorted_if sorted_bus ();
  ashl_load_if load_bus ();
  ashl_feat_if feat_bus ();

  `include "tb_datapath_bench.svh"

  // Unit under test
  ashl_feat u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .obj      (obj_bus),
      .sorted   (sorted_bus),
      .load     (load_bus),
      .feat     (feat_bus)
  );

  logic [ PAIR_W-1:0] load_rdata;
  logic [CHECK_W-1:0] load_rcheck;

  assign load_rdata  = load_bus.rdata_feat;
  assign load_rcheck = load_bus.rcheck_feat;

  `include "tb_load_port.svh"

  // Definition item model
  logic [ITEM_W-1:0] def_model[2][NumItems];
  logic [WORD_CW_W-1:0] def_stored[2][NumItems];
  int unsigned def_errors[2][NumItems];

  task automatic set_def(logic bank, int unsigned item, logic [ITEM_W-1:0] value,
                         int unsigned bits);
    logic [WORD_CW_W-1:0] flip;
    flip = error_flip(bits);
    load_write(bank, ITEM_FEATDEF + ITEM_ADDR_W'(item), value, flip);
    def_model[bank][item]  = value;
    def_stored[bank][item] = {secded_check(PAIR_W'(value)), value} ^ flip;
    def_errors[bank][item] = bits;
  endtask

  // Definitions
  function automatic logic [ITEM_W-1:0] def_a(int unsigned source, int unsigned obj_type,
                                              int unsigned rank, int unsigned field,
                                              int unsigned shift, int signed scale);
    return {16'(scale), 2'b00, 5'(shift), 2'(field), 3'(rank), 2'(obj_type), 2'(source)};
  endfunction

  function automatic logic [ITEM_W-1:0] def_b(int signed offset, int signed empty_value);
    return {16'(empty_value), 16'(offset)};
  endfunction

  function automatic logic [ITEM_W-1:0] random_def_a();
    logic [ITEM_W-1:0] a = $urandom();
    case ($urandom_range(
        5
    ))
      0: a[13:9] = 5'd0;
      1: a[13:9] = 5'd31;
      2: a[31:16] = 16'h7FFF;
      3: a[31:16] = 16'h8000;
      default: ;
    endcase
    return a;
  endfunction

  // Crossings
  typedef struct {
    crossing_ctx_t ctx;
    obj_t [NUM_TYPES-1:0][TOP_N-1:0] top;
    logic [NUM_TYPES-1:0][SUM_W-1:0] pt_sum;
    logic [NUM_TYPES-1:0][COUNT_W-1:0] obj_count;
  } crossing_t;

  typedef struct {
    int unsigned due;
    logic beat;
    crossing_ctx_t ctx;
    logic [FEAT_UNITS-1:0][FEAT_W-1:0] feature;
    logic [FEAT_UNITS-1:0] known;
  } expect_t;

  expect_t expected[$];
  int unsigned beats_checked = 0;
  logic [XID_W-1:0] next_xid = '0;

  function automatic crossing_t make_crossing(int unsigned density);
    crossing_t x;
    for (int unsigned t = 0; t < NUM_TYPES; t++) begin
      for (int unsigned r = 0; r < TOP_N; r++) begin
        x.top[t][r] = obj_t'({$urandom(), $urandom()});
        x.top[t][r].valid = $urandom_range(99) < density;
        if (!x.top[t][r].valid && $urandom_range(1) == 0) x.top[t][r] = '0;
      end
      x.pt_sum[t] = SUM_W'($urandom());
      x.obj_count[t] = COUNT_W'($urandom());
    end
    x.ctx.xid = next_xid;
    x.ctx.bank = 1'($urandom());
    x.ctx.flags = FLAG_W'($urandom()) & 8'h07;
    x.ctx.sbe = 1'($urandom_range(3) == 0);
    next_xid = next_xid + 1'b1;
    return x;
  endfunction

  // Cases the reference reaches
  int unsigned hit_source[4];
  int unsigned hit_field[4];
  int unsigned hit_empty = 0;
  int unsigned hit_shift_zero = 0;
  int unsigned hit_shift_max = 0;
  int unsigned hit_sat_high = 0;
  int unsigned hit_sat_low = 0;

  // Feature arithmetic with wide integers
  function automatic logic [FEAT_W-1:0] reference_feature(crossing_t x, int unsigned f);
    logic [ITEM_W-1:0] a = def_model[x.ctx.bank][2*f];
    logic [ITEM_W-1:0] b = def_model[x.ctx.bank][2*f+1];
    int unsigned source = int'(a[1:0]);
    int unsigned obj_type = int'(a[3:2]);
    int unsigned rank = int'(a[6:4]);
    int unsigned field = int'(a[8:7]);
    int unsigned shift = int'(a[13:9]);
    longint scale = longint'($signed(a[31:16]));
    longint offset = longint'($signed(b[15:0]));
    obj_t o = x.top[obj_type][rank];
    longint r;
    longint p;
    longint q;
    longint v;
    hit_source[source]++;
    if (source == 0 && !o.valid) begin
      hit_empty++;
      return b[31:16];
    end
    if (source == 0) hit_field[field]++;
    if (shift == 0) hit_shift_zero++;
    if (shift == 31) hit_shift_max++;
    case (source)
      0: begin
        case (field)
          0: r = longint'(o.pt);
          1: r = longint'(o.eta);
          2: r = longint'(o.phi);
          default: r = longint'(o.quality);
        endcase
      end
      1: r = longint'(x.pt_sum[obj_type]);
      2: r = longint'(x.obj_count[obj_type]);
      default: r = 0;
    endcase
    p = r * scale;
    q = (p + ((shift > 0) ? (longint'(1) <<< (shift - 1)) : 0)) >>> shift;
    v = q + offset;
    if (v > 32767) begin
      v = 32767;
      hit_sat_high++;
    end
    if (v < -32768) begin
      v = -32768;
      hit_sat_low++;
    end
    return FEAT_W'(v);
  endfunction

  // Sorter stand-in. A crossing leaves LAT_SORT cycles after its last word on
  // the receiver bus, and a datapath reset drops what is inside.
  typedef struct {
    int unsigned due;
    crossing_t   x;
  } sorting_t;

  sorting_t sorting[$];

  always @(negedge clk) begin
    if (!dp_rst_ni) sorting.delete();
    if (sorting.size() > 0 && sorting[0].due == cycle) begin
      sorting_t head;
      head = sorting.pop_front();
      sorted_bus.valid = 1'b1;
      sorted_bus.ctx = head.x.ctx;
      sorted_bus.top = head.x.top;
      sorted_bus.sum = head.x.pt_sum;
      sorted_bus.count = head.x.obj_count;
    end else begin
      sorted_bus.valid = 1'b0;
      sorted_bus.ctx   = crossing_ctx_t'($urandom());
      sorted_bus.top   = {(NUM_TYPES * TOP_N) {obj_t'({$urandom(), $urandom()})}};
    end
  end

  // Last word on the receiver bus, then a cycle of other words whose bank
  // tags must not reach the definitions
  task automatic drive(crossing_t x);
    expect_t e[2];
    logic sbe = x.ctx.sbe;
    logic dbe = x.ctx.flags[FLAG_MODEL];
    @(negedge clk);
    obj_bus.valid = 1'b1;
    obj_bus.sof   = 1'b0;
    obj_bus.eof   = 1'b1;
    obj_bus.ctx   = x.ctx;
    sorting.push_back('{due: cycle + LAT_SORT, x: x});
    for (int unsigned beat = 0; beat < FEAT_BEATS; beat++) begin
      e[beat].due  = cycle + LAT_SORT + LAT_FEAT - 1 + beat;
      e[beat].beat = 1'(beat);
      for (int unsigned u = 0; u < FEAT_UNITS; u++) begin
        int unsigned f = beat * FEAT_UNITS + u;
        int unsigned worst = def_errors[x.ctx.bank][2*f] > def_errors[x.ctx.bank][2*f+1] ?
            def_errors[x.ctx.bank][2*f] : def_errors[x.ctx.bank][2*f+1];
        if (def_errors[x.ctx.bank][2*f] == 1 || def_errors[x.ctx.bank][2*f+1] == 1) sbe = 1'b1;
        if (worst >= 2) dbe = 1'b1;
        e[beat].known[u]   = worst < 2;
        e[beat].feature[u] = reference_feature(x, f);
      end
      e[beat].ctx = x.ctx;
      e[beat].ctx.sbe = sbe;
      e[beat].ctx.flags[FLAG_MODEL] = dbe;
      expected.push_back(e[beat]);
    end
    @(negedge clk);
    obj_bus.valid = 1'($urandom());
    obj_bus.sof   = 1'($urandom());
    obj_bus.eof   = 1'b0;
    obj_bus.ctx   = crossing_ctx_t'($urandom());
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Output monitor
  always @(negedge clk) begin
    if (rst_ni && dp_rst_ni) begin
      if (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t e;
        e = expected.pop_front();
        beats_checked++;
        check(feat_bus.valid && feat_bus.beat == e.beat, $sformatf(
              "xid %0d beat %0d valid at %0d", e.ctx.xid, e.beat, e.due));
        check(feat_bus.ctx == e.ctx, $sformatf(
              "xid %0d beat %0d ctx %h want %h", e.ctx.xid, e.beat, feat_bus.ctx, e.ctx));
        for (int unsigned u = 0; u < FEAT_UNITS; u++) begin
          if (e.known[u]) begin
            check(feat_bus.feature[u] == e.feature[u], $sformatf(
                  "xid %0d feature %0d got %0d want %0d",
                  e.ctx.xid,
                  e.beat * FEAT_UNITS + u,
                  $signed(
                      feat_bus.feature[u]
                  ),
                  $signed(
                      e.feature[u]
                  )
                  ));
          end
        end
      end else begin
        check(!feat_bus.valid, "valid without a beat due");
      end
    end
  end

  task automatic soft_reset();
    dp_rst_ni = 1'b0;
    expected.delete();
    idle(2);
    dp_rst_ni = 1'b1;
    idle(4);
  endtask

  task automatic wait_drained();
    while (expected.size() > 0) @(negedge clk);
    idle(2);
  endtask

  // Directed definitions over both banks
  task automatic directed_defs(logic bank, int unsigned variant);
    for (int unsigned f = 0; f < NUM_FEATURES; f++) begin
      int unsigned source = (f + variant) % 4;
      int unsigned field = (f / 4) % 4;
      int unsigned obj_type = (f / 16) % 4;
      int unsigned rank = (f + variant) % TOP_N;
      int unsigned shift;
      int signed   scale;
      int signed   offset;
      case (f % 8)
        0: begin
          shift  = 0;
          scale  = 1;
          offset = 0;
        end
        1: begin
          shift  = 31;
          scale  = 32767;
          offset = 0;
        end
        2: begin
          shift  = 0;
          scale  = 32767;
          offset = 32767;
        end
        3: begin
          shift  = 0;
          scale  = -32768;
          offset = -32768;
        end
        4: begin
          shift  = 1;
          scale  = 3;
          offset = -5;
        end
        5: begin
          shift  = 4;
          scale  = -7;
          offset = 100;
        end
        6: begin
          shift  = 16;
          scale  = -32768;
          offset = 1;
        end
        default: begin
          shift  = $urandom_range(31);
          scale  = int'($signed(16'($urandom())));
          offset = int'($signed(16'($urandom())));
        end
      endcase
      set_def(bank, 2 * f, def_a(source, obj_type, rank, field, shift, scale), 0);
      set_def(bank, 2 * f + 1, def_b(offset, -1000 - f), 0);
    end
  endtask

  task automatic random_defs(logic bank);
    for (int unsigned f = 0; f < NUM_FEATURES; f++) begin
      set_def(bank, 2 * f, random_def_a(), 0);
      set_def(bank, 2 * f + 1, $urandom(), 0);
    end
  endtask

  initial begin
    void'($urandom(Seed));
    sorted_bus.sum   = '0;
    sorted_bus.count = '0;
    start_bench();

    // Directed definitions
    directed_defs(1'b0, 0);
    directed_defs(1'b1, 1);
    for (int unsigned i = 0; i < 8; i++) begin
      automatic int unsigned item = $urandom_range(NumItems - 1);
      automatic logic bank = 1'($urandom());
      load_read(bank, ITEM_FEATDEF + ITEM_ADDR_W'(item), 1'b1, def_stored[bank][item]);
    end
    load_read(1'b0, ITEM_OBJ_THRESH, 1'b0, '0);
    load_read(1'b1, ITEM_ENGINE_BASE, 1'b0, '0);
    idle(8);

    // Crossings at full rate and closer
    for (int unsigned i = 0; i < 40; i++) begin
      drive(make_crossing(i % 2 == 0 ? 100 : 60));
      idle(SLOT_CYCLES - 2);
    end
    for (int unsigned i = 0; i < 40; i++) begin
      drive(make_crossing($urandom_range(100)));
      idle($urandom_range(12));
    end
    wait_drained();

    // Random definitions
    for (int unsigned round = 0; round < 4; round++) begin
      random_defs(1'b0);
      random_defs(1'b1);
      for (int unsigned i = 0; i < RandomCrossings / 4; i++) begin
        drive(make_crossing($urandom_range(100)));
        idle($urandom_range(SLOT_CYCLES - 2));
      end
      wait_drained();
    end

    // Corrected and uncorrectable words
    directed_defs(1'b0, 2);
    directed_defs(1'b1, 3);
    for (int unsigned bits = 1; bits <= 2; bits++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned beat = 0; beat < FEAT_BEATS; beat++) begin
          automatic int unsigned f = beat * FEAT_UNITS + $urandom_range(FEAT_UNITS - 1);
          automatic int unsigned item = 2 * f + $urandom_range(1);
          automatic logic [ITEM_W-1:0] value = def_model[b][item];
          automatic crossing_t x;
          set_def(1'(b), item, value, bits);
          repeat (2) begin
            x = make_crossing(70);
            x.ctx.bank = 1'(b);
            x.ctx.flags = '0;
            x.ctx.sbe = 1'b0;
            drive(x);
            x = make_crossing(70);
            x.ctx.bank = 1'(b == 0);
            x.ctx.flags = '0;
            x.ctx.sbe = 1'b0;
            drive(x);
            idle(SLOT_CYCLES - 4);
          end
          wait_drained();
          load_read(1'(b), ITEM_FEATDEF + ITEM_ADDR_W'(item), 1'b1, def_stored[b][item]);
          set_def(1'(b), item, value, 0);
        end
      end
    end
    wait_drained();

    // Soft reset with crossings in flight
    drive(make_crossing(80));
    idle(1);
    soft_reset();
    drive(make_crossing(80));
    idle(LAT_SORT + 1);
    soft_reset();
    drive(make_crossing(80));
    wait_drained();

    check(beats_checked > RandomCrossings * 2, $sformatf("beats checked %0d", beats_checked));
    for (int i = 0; i < 4; i++) begin
      check(hit_source[i] > 0 && hit_field[i] > 0, $sformatf("source or field %0d unused", i));
    end
    check(hit_empty > 0 && hit_shift_zero > 0 && hit_shift_max > 0, "empty or shift case missed");
    check(hit_sat_high > 0 && hit_sat_low > 0, "saturation case missed");
    $display("feat: empty %0d, shift 0 %0d, shift 31 %0d, saturated high %0d, low %0d", hit_empty,
             hit_shift_zero, hit_shift_max, hit_sat_high, hit_sat_low);
    $display("feat: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "feat: FAILED");
    $finish;
  end

endmodule
