// Link and marker inputs from traffic.txt, one line per cycle

class tb_trk_driver;
  virtual tb_trk_if vif;
  tb_trk_case cs;
  bit done;

  function new(virtual tb_trk_if vif, tb_trk_case cs);
    this.vif = vif;
    this.cs = cs;
  endfunction

  function void idle();
    vif.link_data_i  = '0;
    vif.link_valid_i = '0;
    vif.link_sof_i   = '0;
    vif.marker_i     = 0;
    vif.marker_xid_i = '0;
  endfunction

  // Starts at the falling edge of traffic cycle 0
  task play();
    for (int line = 0; line < cs.cycles; line++) begin
      vif.link_data_i  = cs.link_data[line];
      vif.link_valid_i = cs.link_valid[line];
      vif.link_sof_i   = cs.link_sof[line];
      vif.marker_i     = cs.marker[line];
      vif.marker_xid_i = cs.marker_xid[line];
      @(negedge vif.clk_i);
    end
    idle();
    done = 1;
  endtask

  // rst_ni low at the traffic cycles of resets.txt, while the traffic goes on
  task hold_resets(longint start);
    foreach (cs.reset_cycles[i]) begin
      while (now_cycle < start + cs.reset_cycles[i]) @(negedge vif.clk_i);
      vif.rst_ni = 0;
      repeat (cs.reset_lengths[i]) @(negedge vif.clk_i);
      vif.rst_ni = 1;
    end
  endtask
endclass
