// Unit testbench of the two track fitters, driven from vectors of the reference model
module tb_fit;
  import ashl_trk_pkg::*;

  localparam string UNIT = "trk_fit";
  localparam string FOLDER = "build/trk_unit_fit";
  localparam bit JUNK_INPUTS = 1'b1;
  localparam int unsigned FIRST_BEAT = LAT_FIT - FIT_BEATS + 1;

  typedef struct {
    longint unsigned due;
    int unsigned beats;
    int number;
    trk_ctx_t ctx;
    fit_t [NUM_SLOTS-1:0] result;
    string what;
  } expect_t;

  `include "tb_trk_unit.svh"

  ashl_trk_slot_if slots ();
  ashl_trk_load_if load ();
  ashl_trk_fit_if fits ();

  ashl_trk_fit u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dp_rst_ni(dp_rst_n),
      .slots    (slots),
      .load     (load),
      .fits     (fits)
  );

  logic [LOAD_DATA_W-1:0] read_data;
  logic [LOAD_CHECK_W-1:0] read_check;

  assign read_data  = load.rdata_fit;
  assign read_check = load.rcheck_fit;

  `include "tb_trk_unit_load.svh"

  function automatic slot_t junk_slot();
    return slot_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  task automatic quiet();
    quiet_load();
    slots.valid = 1'b0;
  endtask

  // Junk outside the strobe, which the driver writes over in its own cycle
  longint unsigned strobe_cycle = '1;

  always @(negedge clk) begin
    if (!hold_inputs && cycle != strobe_cycle) begin
      slots.ctx = junk_ctx();
      for (int s = 0; s < NUM_SLOTS; s++) slots.slot[s] = junk_slot();
    end
  end

  function automatic string fit_text(fit_t fit);
    return $sformatf(
        "valid %0d dbe %0d road %0d comb %0d set %0d pattern %0d hits %02x stubs %02x/%08x curv %0d phi0 %0d cot %0d z0 %0d chi2 %0d",
        fit.valid, fit.dbe, fit.road, fit.comb, fit.set, fit.pattern, fit.hits, fit.stub_valid,
        fit.stub, int'($signed(fit.curv)), int'($signed(fit.phi0)), int'($signed(fit.cot)),
        int'($signed(fit.z0)), fit.chi2);
  endfunction

  // Parameters of an unusable fit and stubs of empty layers are not compared
  function automatic bit same_fit(fit_t seen, fit_t wanted);
    if (!wanted.valid) return !seen.valid;
    if (seen.valid != 1'b1 || seen.dbe != wanted.dbe || seen.road != wanted.road ||
        seen.comb != wanted.comb || seen.set != wanted.set || seen.pattern != wanted.pattern ||
        seen.hits != wanted.hits || seen.stub_valid != wanted.stub_valid) begin
      return 1'b0;
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (wanted.stub_valid[l] && seen.stub[l] != wanted.stub[l]) return 1'b0;
    end
    if (wanted.dbe) return 1'b1;
    return seen.curv == wanted.curv && seen.phi0 == wanted.phi0 && seen.cot == wanted.cot &&
        seen.z0 == wanted.z0 && seen.chi2 == wanted.chi2;
  endfunction

  // Fit scoreboard, one verdict per crossing after its last beat
  always @(negedge clk) begin
    if (started) begin
      if (pending.size() != 0 && cycle >= pending[0].due) begin
        int unsigned beat;
        beat = int'(cycle - pending[0].due);
        if (pending[0].what == "") begin
          if (!fits.valid || fits.sof != (beat == 0) || fits.eof != (beat == FIT_BEATS - 1) ||
              fits.beat != ashl_pkg::WORD_IDX_W'(beat)) begin
            pending[0].what = $sformatf("beat %0d valid %0d sof %0d eof %0d beat %0d", beat,
                                        fits.valid, fits.sof, fits.eof, fits.beat);
          end
          for (int r = 0; r < NUM_FITTERS && pending[0].what == ""; r++) begin
            if (!same_fit(fits.result[r], pending[0].result[NUM_FITTERS*beat+r])) begin
              pending[0].what = $sformatf("slot %0d %s, expected %s", NUM_FITTERS * beat + r,
                                          fit_text(fits.result[r]),
                                          fit_text(pending[0].result[NUM_FITTERS*beat+r]));
            end
          end
          if (beat == FIT_BEATS - 1 && pending[0].what == "" && fits.ctx != pending[0].ctx) begin
            pending[0].what = {"ctx ", ctx_text(fits.ctx), ", expected ", ctx_text(pending[0].ctx)};
          end
        end
        if (beat + 1 >= pending[0].beats) begin
          check(pending[0].what == "", $sformatf("crossing %0d: %s", pending[0].number,
                                                 pending[0].what));
          void'(pending.pop_front());
          progress = cycle;
        end
      end else if (fits.valid) begin
        check(1'b0, $sformatf("fit beat %0d of xid %03x with no crossing due", fits.beat,
                              fits.ctx.xid));
      end
    end
  end

  task automatic do_crossing();
    expect_t e;
    int unsigned bank;
    trk_ctx_t ctx;
    slot_t [NUM_SLOTS-1:0] slot;
    int unsigned field[26];
    int unsigned result[6];

    void'($fscanf(fd, "%h", bank));
    read_ctx(ctx);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int f = 0; f < 26; f++) void'($fscanf(fd, "%h", field[f]));
      slot[s].valid = field[0][0];
      slot[s].road = ROAD_IDX_W'(field[1]);
      slot[s].comb = COMB_IDX_W'(field[2]);
      slot[s].set = SET_W'(field[3]);
      slot[s].variant = VARIANT_W'(field[4]);
      slot[s].pattern = PATTERN_IDX_W'(field[5]);
      slot[s].hits = NUM_LAYERS'(field[6]);
      slot[s].stub_valid = NUM_LAYERS'(field[7]);
      for (int l = 0; l < NUM_LAYERS; l++) begin
        slot[s].stub[l] = STUB_IDX_W'(field[8+l]);
        slot[s].phi[l] = PHI_W'(field[14+l]);
        slot[s].z[l] = Z_W'(field[20+l]);
      end
    end
    read_ctx(e.ctx);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int f = 0; f < 6; f++) void'($fscanf(fd, "%h", result[f]));
      e.result[s] = '0;
      e.result[s].valid = slot[s].valid;
      e.result[s].dbe = result[0][0];
      e.result[s].road = slot[s].road;
      e.result[s].comb = slot[s].comb;
      e.result[s].set = slot[s].set;
      e.result[s].pattern = slot[s].pattern;
      e.result[s].hits = slot[s].hits;
      e.result[s].stub_valid = slot[s].stub_valid;
      e.result[s].stub = slot[s].stub;
      e.result[s].curv = PARAM_W'(result[1]);
      e.result[s].phi0 = PARAM_W'(result[2]);
      e.result[s].cot = PARAM_W'(result[3]);
      e.result[s].z0 = PARAM_W'(result[4]);
      e.result[s].chi2 = CHI2_W'(result[5]);
    end

    wait_until(next_issue);
    wait_until(ready_at[bank]);
    strobe_cycle = cycle;
    slots.valid = 1'b1;
    slots.ctx = ctx;
    slots.slot = slot;
    e.due = cycle + 64'(FIRST_BEAT);
    e.beats = FIT_BEATS;
    e.what = "";
    queue_crossing(e);
    busy_until[bank] = cycle + 64'(LAT_FIT);
  endtask

  // Beats due after the first cycle of a reset never come, so a crossing can be cut short
  task automatic do_reset(bit hardware);
    int unsigned cycles;
    void'($fscanf(fd, "%d", cycles));
    drop_late_results();
    foreach (pending[i]) begin
      if (pending[i].due + 64'(pending[i].beats) > cycle + 1) pending[i].beats = int'(cycle - pending[i].due) + 1;
    end
    if (hardware) reads.delete();
    hold_reset(cycles, hardware);
  endtask

  task automatic run_command(string kind, output bit known);
    known = 1'b1;
    case (kind)
      "W": do_write();
      "R": do_read();
      "X": do_crossing();
      "D": do_reset(1'b0);
      "H": do_reset(1'b1);
      default: known = 1'b0;
    endcase
  endtask

  initial begin
    open_vectors();
    slots.ctx = junk_ctx();
    for (int s = 0; s < NUM_SLOTS; s++) slots.slot[s] = junk_slot();
    quiet();

    run_vectors();

    drain(LAT_FIT + LOAD_RD_LAT + 4);
    check(pending.size() == 0, $sformatf("%0d crossings never left the fitters", pending.size()));
    check(reads.size() == 0, $sformatf("%0d reads never returned", reads.size()));
    finish_run();
  end

endmodule
