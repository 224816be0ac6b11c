// Scoreboard of the track units that give one result a crossing

  task automatic score_result(bit valid, logic [ashl_pkg::XID_W-1:0] xid, string noun);
    while (pending.size() != 0 && pending[0].due < cycle) begin
      check(1'b0, $sformatf("crossing %0d: no %s in cycle %0d", pending[0].number, noun,
                            pending[0].due));
      void'(pending.pop_front());
    end
    if (valid) begin
      if (pending.size() != 0 && pending[0].due == cycle) begin
        compare_result(pending.pop_front());
        progress = cycle;
      end else begin
        check(1'b0, $sformatf("%s of xid %03x with no crossing due", noun, xid));
      end
    end
  endtask
