// Partial-score beats by cycle from M_0, as written by the reference model

class tb_casc_beats;
  logic [CASC_W-1:0] data_at[longint];
  longint last_cycle = -1;

  function bit load(string path);
    tb_text_file file = new(path);
    string words[$];
    if (!file.open()) return 0;

    while (file.next(
        words
    )) begin
      int cycle;
      logic [63:0] hex;
      if (words.size() != 2 || !parse_dec(words[0], cycle) || !parse_hex(words[1], hex)) begin
        file.error("expected '<cycle> <beat>'");
        break;
      end
      if (data_at.exists(cycle) || cycle <= last_cycle)
        file.error("cycles not in increasing order");
      data_at[cycle] = hex;
      last_cycle = cycle;
    end
    file.close();
    return error_count == 0;
  endfunction
endclass
