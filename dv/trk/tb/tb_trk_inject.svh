// Result writes of default.txt, spoiled by tb_trk_top so that their crossings leave as default frames

class tb_trk_inject_entry;
  int line_number;
  // Traffic cycle of the crossing's T0
  longint t0;
  logic [XID_W-1:0] xid;
  bit missing;
  logic [XID_W-1:0] forced_xid;
  // Traffic cycle of the spoiled write, or -1
  longint applied = -1;
endclass

class tb_trk_inject;
  string dir;
  tb_trk_inject_entry entries[$];

  function new(string dir);
    this.dir = dir;
  endfunction

  // default.txt, present exactly when meta.txt counts its lines
  function bit load(tb_trk_case cs);
    tb_text_file file;
    string words[$];
    int count;
    int fd;

    if (!cs.meta.exists("default_inject")) begin
      fd = $fopen({dir, "/default.txt"}, "r");
      if (fd != 0) begin
        $fclose(fd);
        report_error($sformatf("%s/default.txt exists, but meta.txt has no 'default_inject'", dir));
      end
      return error_count == 0;
    end
    if (!parse_dec(cs.meta["default_inject"], count)) begin
      report_error($sformatf("%s/meta.txt: bad default_inject '%s'", dir, cs.meta["default_inject"]
                   ));
      return 0;
    end

    file = new({dir, "/default.txt"});
    if (!file.open()) return 0;
    while (file.next(
        words
    )) begin
      tb_trk_inject_entry entry = new();
      logic [63:0] hex = '0;
      logic [63:0] forced = '0;
      int t0 = 0;
      bit ok = words.size() == 3 || words.size() == 4;
      ok = ok && parse_dec(words[0], t0);
      ok = ok && parse_hex(words[1], hex);
      if (ok && words.size() == 4) ok = parse_hex(words[3], forced);
      ok = ok && t0 >= 0 && hex < (1 << XID_W) && forced < (1 << XID_W);
      entry.line_number = file.line_number;
      entry.t0 = t0;
      entry.xid = hex[XID_W-1:0];
      entry.forced_xid = forced[XID_W-1:0];
      if (ok && words.size() == 3 && words[2] == "missing") begin
        entry.missing = 1;
      end else if (!ok || words.size() != 4 || words[2] != "wrong_id") begin
        file.error("expected '<T0> <xid> missing' or '<T0> <xid> wrong_id <forced xid>'");
        break;
      end
      if (entries.size() > 0 && entry.t0 <= entries[$].t0) file.error("T0 out of order");
      entries.push_back(entry);
    end
    file.close();
    if (entries.size() != count)
      report_error($sformatf(
                   "%s/default.txt: %0d lines, meta.txt says %0d", dir, entries.size(), count));
    return error_count == 0;
  endfunction

  function void final_checks();
    int done = 0;
    foreach (entries[i]) begin
      if (entries[i].applied >= 0) done++;
      else
        report_error($sformatf(
                     "default.txt:%0d: the result write of crossing %03h was never spoiled",
                     entries[i].line_number,
                     entries[i].xid
                     ));
    end
    if (entries.size() > 0)
      $display("default injection: %0d of %0d result writes spoiled", done, entries.size());
  endfunction
endclass
