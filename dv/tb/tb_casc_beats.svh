// Partial-score beats by cycle from M_0, as written by the reference model

class tb_casc_beats;
  logic [CASC_W-1:0] data_at[longint];
  longint last_cycle = -1;

  function bit load(string path);
    int fd;
    string line;
    string words[$];
    int line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      int cycle;
      logic [63:0] hex;
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_dec(words[0], cycle) || !parse_hex(words[1], hex)) begin
        report_error($sformatf("%s:%0d: expected '<cycle> <beat>'", path, line_number));
        break;
      end
      if (data_at.exists(cycle) || cycle <= last_cycle)
        report_error($sformatf("%s:%0d: cycles not in increasing order", path, line_number));
      data_at[cycle] = hex;
      last_cycle = cycle;
    end
    $fclose(fd);
    return error_count == 0;
  endfunction
endclass
