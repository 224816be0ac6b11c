// Cascade partner model, driving casc_in with the beats of casc_in.txt and random data between them

class tb_casc_bfm;
  virtual tb_casc_if cvif;
  tb_case cs;
  tb_casc_beats beats;
  int sent;

  function new(virtual tb_casc_if cvif, tb_case cs);
    this.cvif = cvif;
    this.cs = cs;
    beats = new();
  endfunction

  function bit load();
    return beats.load({cs.dir, "/casc_in.txt"});
  endfunction

  task run();
    forever begin
      longint relative = (cs.m0 >= 0) ? now_cycle - cs.m0 : -1;
      if (cs.m0 >= 0 && beats.data_at.exists(relative)) begin
        cvif.in_valid = 1;
        cvif.in_data  = beats.data_at[relative];
        sent++;
      end else begin
        cvif.in_valid = 0;
        cvif.in_data  = {$urandom, $urandom};
      end
      @(negedge cvif.clk_i);
    end
  endtask

  function void final_checks();
    $display("partner: %0d of %0d beats sent", sent, beats.data_at.num());
    if (sent != beats.data_at.num())
      report_error($sformatf("partner sent %0d of %0d beats", sent, beats.data_at.num()));
  endfunction
endclass
