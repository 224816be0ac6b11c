// Builds one or two cascade chips for a case and runs them

class tb_casc_chip;
  string name;
  virtual tb_bdt_if vif;
  tb_case cs;
  tb_trigger_sink sink;
  tb_casc_host host;
  tb_casc_checker partial;
  tb_irq_check irq;
  std::mailbox #(longint) reset_events;

  function new(string name, virtual tb_bdt_if vif, virtual tb_casc_if cvif, string dir);
    this.name = name;
    this.vif = vif;
    cs = new(dir);
    partial = new(name, vif, cvif, cs);
    irq = new(vif, cs);
    reset_events = new();
  endfunction
endclass

class tb_casc_env extends tb_env_base;
  string dir;
  bit pair;
  int stages_ab;
  int stages_ba;
  tb_cover coverage;
  tb_casc_sync sync;
  tb_casc_chip chips[$];
  tb_link_source link;
  tb_marker_driver marker;
  tb_casc_bfm partner;

  virtual tb_bdt_if vif_a;
  virtual tb_bdt_if vif_b;
  virtual tb_casc_if cvif_a;
  virtual tb_casc_if cvif_b;
  virtual tb_casc_if cvif_partner;

  function new(virtual tb_bdt_if vif_a, virtual tb_bdt_if vif_b, virtual tb_casc_if cvif_a,
               virtual tb_casc_if cvif_b, virtual tb_casc_if cvif_partner, string dir);
    this.vif_a = vif_a;
    this.vif_b = vif_b;
    this.cvif_a = cvif_a;
    this.cvif_b = cvif_b;
    this.cvif_partner = cvif_partner;
    this.dir = dir;
    coverage = new();
    coverage.cascade = 1;
    sync = new();
  endfunction

  // casc.txt: C <pair|partner> <stages A to B> <stages B to A>
  local function bit load_mode();
    int fd;
    string line;
    string words[$];
    fd = $fopen({dir, "/casc.txt"}, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s/casc.txt", dir));
      return 0;
    end
    void'($fgets(line, fd));
    $fclose(fd);
    split_words(line, words);
    if (words.size() != 4 || words[0] != "C" || !(words[1] inside {"pair", "partner"}) ||
        !parse_dec(
            words[2], stages_ab
        ) || !parse_dec(
            words[3], stages_ba
        ) || stages_ab < 0 || stages_ab > CASC_STAGES_MAX || stages_ba < 0 ||
            stages_ba > CASC_STAGES_MAX) begin
      report_error($sformatf("%s/casc.txt: expected 'C <pair|partner> <stages> <stages>'", dir));
      return 0;
    end
    pair = words[1] == "pair";
    return 1;
  endfunction

  virtual function bit load();
    tb_casc_chip chip;
    if (!load_mode()) return 0;
    chip = new("a", vif_a, cvif_a, {dir, "/a"});
    chips.push_back(chip);
    if (pair) begin
      chip = new("b", vif_b, cvif_b, {dir, "/b"});
      chips.push_back(chip);
    end
    foreach (chips[i]) begin
      if (!chips[i].cs.load() || !chips[i].partial.load()) return 0;
      sync.cases.push_back(chips[i].cs);
    end
    sync.expected = chips.size();

    chip = chips[0];
    link = new(vif_a, chip.cs, coverage);
    link.build();
    marker = new(vif_a, chip.cs, coverage);
    if (!pair) begin
      partner = new(cvif_partner, chip.cs);
      if (!partner.load()) return 0;
    end
    foreach (chips[i]) begin
      chip = chips[i];
      if (chip.cs.num_slots != chips[0].cs.num_slots || chip.cs.rx_offset != chips[0].cs.rx_offset)
        report_error($sformatf("chip %s: stream differs from chip a", chip.name));
      chip.sink = new(chip.vif, chip.cs, link, chip.reset_events);
      chip.sink.coverage = coverage;
      coverage.sample_irq_trace(chip.cs);
      chip.host = new(chip.vif, chip.cs, coverage, chip.sink, chip.reset_events, sync);
      report_info($sformatf(
                  "case %s chip %s: R %0d L %0d, %0d slots, %0d operations, %0d results, %0d beats expected",
                  case_name,
                  chip.name,
                  chip.cs.rx_offset,
                  chip.cs.latency,
                  chip.cs.num_slots,
                  chip.cs.ops.size(),
                  chip.cs.expects.size(),
                  chip.partial.expected.data_at.num()
                  ));
    end
    if (pair)
      report_info($sformatf(
                  "case %s: two chips, %0d stages a to b, %0d stages b to a",
                  case_name,
                  stages_ab,
                  stages_ba
                  ));
    else report_info($sformatf("case %s: chip a with the partner model", case_name));
    return error_count == 0;
  endfunction

  virtual function longint cycle_bound();
    longint bound = 0;
    foreach (chips[i]) if (chips[i].cs.cycle_bound() > bound) bound = chips[i].cs.cycle_bound();
    return bound;
  endfunction

  virtual task run();
    fork
      link.run();
      marker.run();
      coverage.watch(vif_a);
    join_none
    if (!pair)
      fork
        partner.run();
      join_none
    foreach (chips[i]) begin
      automatic tb_casc_chip chip = chips[i];
      fork
        chip.sink.run();
        chip.partial.run();
        chip.irq.run();
      join_none
    end
    if (pair)
      fork
        chips[0].host.run();
        chips[1].host.run();
      join
    else chips[0].host.run();
  endtask

  virtual function void finish();
    foreach (chips[i]) begin
      $display("chip %s:", chips[i].name);
      chips[i].sink.final_checks();
      chips[i].partial.final_checks();
      chips[i].irq.final_checks();
    end
    if (!pair) partner.final_checks();
    coverage.summary();
    finish_case();
  endfunction
endclass
