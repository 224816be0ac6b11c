// Checks every cycle of a chip's partial-score output against casc_out.txt

class tb_casc_checker;
  string name;
  virtual tb_bdt_if vif;
  virtual tb_casc_if cvif;
  tb_case cs;
  tb_casc_beats expected;
  int matched;
  int seen;
  bit reset_before;

  function new(string name, virtual tb_bdt_if vif, virtual tb_casc_if cvif, tb_case cs);
    this.name = name;
    this.vif  = vif;
    this.cvif = cvif;
    this.cs   = cs;
    expected  = new();
  endfunction

  function bit load();
    return expected.load({cs.dir, "/casc_out.txt"});
  endfunction

  local function string beat_fields(logic [CASC_W-1:0] data);
    if (data[63:62] == 0)
      return $sformatf("beat 0 xid %03h flags %02h gen %04h", data[11:0], data[19:12], data[35:20]);
    return $sformatf(
        "beat %0d sums %07h %07h",
        data[63:62],
        data[2*CASC_SUM_W-1:CASC_SUM_W],
        data[CASC_SUM_W-1:0]
    );
  endfunction

  local function void check_cycle();
    bit in_reset = reset_before;
    longint relative = now_cycle - cs.m0;
    bit armed = cs.m0 >= 0;
    bit due = armed && expected.data_at.exists(relative);
    reset_before = !vif.rst_ni;

    if (cvif.out_valid) seen++;
    if (in_reset && cvif.out_valid) begin
      report_error($sformatf("chip %s: partial-score beat in reset", name));
      return;
    end
    if (cvif.out_valid && !due) begin
      report_error($sformatf(
                   "chip %s: unexpected partial-score beat at cycle %0d (M_0+%0d): %016h (%s)",
                   name,
                   now_cycle,
                   relative,
                   cvif.out_data,
                   beat_fields(
                       cvif.out_data
                   )
                   ));
    end else if (due && !cvif.out_valid) begin
      report_error($sformatf(
                   "chip %s: partial-score beat missing at M_0+%0d, expected %016h (%s)",
                   name,
                   relative,
                   expected.data_at[relative],
                   beat_fields(
                       expected.data_at[relative]
                   )
                   ));
    end else if (due) begin
      if (cvif.out_data != expected.data_at[relative])
        report_error($sformatf(
                     "chip %s: partial-score beat at M_0+%0d %016h (%s), expected %016h (%s)",
                     name,
                     relative,
                     cvif.out_data,
                     beat_fields(
                         cvif.out_data
                     ),
                     expected.data_at[relative],
                     beat_fields(
                         expected.data_at[relative]
                     )
                     ));
      else matched++;
    end
  endfunction

  task run();
    forever begin
      @(negedge cvif.clk_i);
      #(SETTLE_PS);
      check_cycle();
    end
  endtask

  function void final_checks();
    $display("chip %s: partial scores %0d of %0d beats matched, %0d seen", name, matched,
             expected.data_at.num(), seen);
    if (matched != expected.data_at.num())
      report_error(
          $sformatf(
          "chip %s: %0d of %0d partial-score beats matched", name, matched, expected.data_at.num()
          ));
  endfunction
endclass
