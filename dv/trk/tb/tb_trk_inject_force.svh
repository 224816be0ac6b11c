// Default frame injection, included in tb_trk_top

// Output controller of the DUT. We spoil one result write into its frame buffer per line of
// default.txt, by holding the buffer's push low or by forcing the crossing ID of the head written.
`define TB_TRK_OUT dut.u_core.u_out

logic [XID_W-1:0] inject_xid;

task automatic inject_defaults(tb_trk_inject inject, tb_trk_sink sink, int latency);
  while (sink.start < 0) @(negedge clk);

  foreach (inject.entries[i]) begin
    tb_trk_inject_entry entry = inject.entries[i];
    longint due = sink.start + entry.t0;
    bit found = 0;

    // Result write of the crossing, due before T0 + L
    while (now_cycle < due) @(negedge clk);
    while (now_cycle < due + longint'(latency)) begin
      #(SETTLE_PS);
      if (`TB_TRK_OUT.tracks.valid && `TB_TRK_OUT.tracks.ctx.xid == entry.xid) begin
        found = 1;
        break;
      end
      @(negedge clk);
    end
    if (!found) begin
      report_error($sformatf(
                   "default.txt:%0d: no result write of crossing %03h between T0 and T0 + L",
                   entry.line_number,
                   entry.xid
                   ));
      continue;
    end

    // Spoil it for the one rising edge that writes it
    entry.applied = now_cycle - sink.start;
    inject_xid = entry.forced_xid;
    if (entry.missing) force `TB_TRK_OUT.u_buf.push_i = 1'b0;
    else force `TB_TRK_OUT.head_in.ctx.xid = inject_xid;
    @(negedge clk);

    // head_in is a variable, so it holds the forced ID after the release until its next
    // evaluation. The next result's context changes it before that result is written.
    if (entry.missing) release `TB_TRK_OUT.u_buf.push_i;
    else release `TB_TRK_OUT.head_in.ctx.xid;
    report_info($sformatf(
                "default.txt:%0d: result write of crossing %03h spoiled in traffic cycle %0d",
                entry.line_number,
                entry.xid,
                entry.applied
                ));
  end
endtask

`undef TB_TRK_OUT
