// Stimulus and event coverage, with plain counters for the summary

typedef enum int {
  EVENT_SWAP,
  EVENT_HARD_RESET,
  EVENT_SOFT_RESET,
  EVENT_RELOCK
} event_kind_e;

class tb_cover;
  int fault_kind;
  int skew_value;
  int marker_kind;
  int event_kind;

  int fault_count[NUM_FAULTS];
  int marker_count[NUM_MARKER_KINDS];
  int skew_zero_count;
  int skew_max_count;
  int event_count[4];

  covergroup lane_cg;
    coverpoint fault_kind {bins kind[] = {[0 : NUM_FAULTS - 1]};}
    coverpoint skew_value {
      bins zero = {0}; bins middle = {[1 : SLIP_MAX - 1]}; bins max = {SLIP_MAX};
    }
  endgroup

  covergroup marker_cg;
    coverpoint marker_kind {bins kind[] = {[0 : NUM_MARKER_KINDS - 1]};}
  endgroup

  covergroup event_cg;
    coverpoint event_kind {
      bins swap = {EVENT_SWAP};
      bins hard_reset = {EVENT_HARD_RESET};
      bins soft_reset = {EVENT_SOFT_RESET};
      bins relock = {EVENT_RELOCK};
    }
  endgroup

  function new();
    lane_cg   = new();
    marker_cg = new();
    event_cg  = new();
  endfunction

  function void sample_lane(int fault, int skew);
    fault_kind = fault;
    skew_value = skew;
    fault_count[fault]++;
    if (skew == 0) skew_zero_count++;
    if (skew == SLIP_MAX) skew_max_count++;
    lane_cg.sample();
  endfunction

  function void sample_marker(int kind);
    marker_kind = kind;
    marker_count[kind]++;
    marker_cg.sample();
  endfunction

  function void sample_event(event_kind_e kind);
    event_kind = kind;
    event_count[kind]++;
    event_cg.sample();
  endfunction

  function void summary();
    string missed = "";
    string fault_names[NUM_FAULTS] = '{
        "none",
        "crc",
        "missing",
        "late",
        "early",
        "xid",
        "length",
        "garbage"
    };
    string marker_names[NUM_MARKER_KINDS] = '{"normal", "missing", "mistimed", "wrong_id"};
    string line = "cover: faults";
    foreach (fault_count[i]) begin
      line = $sformatf("%s %s %0d", line, fault_names[i], fault_count[i]);
      if (fault_count[i] == 0) missed = {missed, " fault_", fault_names[i]};
    end
    $display("%s", line);
    line = "cover: markers";
    foreach (marker_count[i]) begin
      line = $sformatf("%s %s %0d", line, marker_names[i], marker_count[i]);
      if (marker_count[i] == 0) missed = {missed, " marker_", marker_names[i]};
    end
    $display("%s", line);
    $display("cover: skew0 %0d skew%0d %0d swaps %0d hard_resets %0d soft_resets %0d relocks %0d",
             skew_zero_count, SLIP_MAX, skew_max_count, event_count[EVENT_SWAP],
             event_count[EVENT_HARD_RESET], event_count[EVENT_SOFT_RESET],
             event_count[EVENT_RELOCK]);
    if (skew_zero_count == 0) missed = {missed, " skew0"};
    if (skew_max_count == 0) missed = {missed, " skew8"};
    foreach (event_count[i]) begin
      event_kind_e kind = event_kind_e'(i);
      if (event_count[i] == 0) missed = {missed, " ", kind.name()};
    end
    if (missed != "") $display("cover: not hit:%s", missed);
  endfunction
endclass
