// Classes and helpers of both top-level testbenches
package tb_pkg;
  import ashl_pkg::*;

  // Cycle arithmetic mixes int and longint throughout and is exact either way
  /* verilator lint_off WIDTHEXPAND */

  // Inputs change at the falling edge and outputs are read SETTLE_PS later, so
  // combinational ready paths have settled and nothing races the rising edge.
  localparam int unsigned CLK_HALF_PS = 1136;
  localparam int unsigned SETTLE_PS = 400;

  localparam int unsigned INITIAL_RESET_CYCLES = 10;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned AXI_TIMEOUT = 1000;
  localparam int unsigned LATENCY_TARGET = 88;
  localparam int unsigned LATENCY_TARGET_MAX_L = 80;

  // Lane fault codes of xings.txt
  localparam int unsigned FAULT_NONE = 0;
  localparam int unsigned FAULT_CRC = 1;
  localparam int unsigned FAULT_MISSING = 2;
  localparam int unsigned FAULT_LATE = 3;
  localparam int unsigned FAULT_EARLY = 4;
  localparam int unsigned FAULT_XID = 5;
  localparam int unsigned FAULT_LENGTH = 6;
  localparam int unsigned FAULT_GARBAGE = 7;
  localparam int unsigned NUM_FAULTS = 8;

  // Marker kinds of xings.txt
  localparam int unsigned MARKER_NORMAL = 0;
  localparam int unsigned MARKER_MISSING = 1;
  localparam int unsigned MARKER_MISTIMED = 2;
  localparam int unsigned MARKER_WRONG_ID = 3;
  localparam int unsigned NUM_MARKER_KINDS = 4;
  localparam int unsigned MISTIMED_PHASE = 5;

  localparam logic [1:0] RESP_OKAY = 2'd0;

  // Run state shared by every class
  longint now_cycle;
  int unsigned error_count;
  string first_error = "";
  string case_name = "unnamed";

  // Register addresses from the case's regs.txt
  logic [AXI_ADDR_W-1:0] register_at[string];

  function automatic logic [AXI_ADDR_W-1:0] reg_addr(string name);
    if (!register_at.exists(name)) begin
      report_error($sformatf("register %s is not in regs.txt", name));
      return '1;
    end
    return register_at[name];
  endfunction

  function automatic string reg_name(logic [AXI_ADDR_W-1:0] addr);
    foreach (register_at[name]) if (register_at[name] == addr) return name;
    return "";
  endfunction

  function automatic void report_error(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    $display("[%0d] ERROR: %s", now_cycle, message);
    if (error_count >= MAX_ERRORS) begin
      $display("[%0d] stopping after %0d errors", now_cycle, error_count);
      finish_case();
    end
  endfunction

  function automatic void report_info(string message);
    $display("[%0d] %s", now_cycle, message);
  endfunction

  function automatic void finish_case();
    if (error_count == 0) begin
      $display("case %s: PASS", case_name);
      $finish;
    end else begin
      $display("case %s: FAIL (%s)", case_name, first_error);
      $fatal(1, "case %s: %0d errors", case_name, error_count);
    end
  endfunction

  // Text parsing
  function automatic void split_words(string line, ref string words[$]);
    int start = -1;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      byte character = (i < line.len()) ? line.getc(i) : 8'h20;
      bit blank = character == 8'h20 || character == 8'h09 || character == 8'h0a ||
          character == 8'h0d;
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit parse_hex(string text, output logic [63:0] value);
    int first = 0;
    value = '0;
    if (text.len() > 2 && text.substr(0, 1) == "0x") first = 2;
    if (text.len() == first || text.len() - first > 16) return 0;
    for (int i = first; i < text.len(); i++) begin
      byte character = text.getc(i);
      logic [3:0] nibble;
      if (character >= "0" && character <= "9") nibble = 4'(character - "0");
      else if (character >= "a" && character <= "f") nibble = 4'(character - "a" + 10);
      else if (character >= "A" && character <= "F") nibble = 4'(character - "A" + 10);
      else return 0;
      value = {value[59:0], nibble};
    end
    return 1;
  endfunction

  function automatic bit parse_dec(string text, output int value);
    int first = 0;
    bit negative = 0;
    value = 0;
    if (text.len() > 0 && text.getc(0) == "-") begin
      negative = 1;
      first = 1;
    end
    if (text.len() == first || text.len() - first > 9) return 0;
    for (int i = first; i < text.len(); i++) begin
      byte character = text.getc(i);
      if (character < "0" || character > "9") return 0;
      value = value * 10 + int'(character - "0");
    end
    if (negative) value = -value;
    return 1;
  endfunction

  // A case file read as words, one line at a time, with blank lines skipped
  class tb_text_file;
    string path;
    int line_number;
    local int fd;

    function new(string path);
      this.path = path;
    endfunction

    function bit open();
      fd = $fopen(path, "r");
      if (fd == 0) begin
        report_error($sformatf("cannot open %s", path));
        return 0;
      end
      return 1;
    endfunction

    function bit next(ref string words[$]);
      string line;
      while ($fgets(
          line, fd
      ) > 0) begin
        line_number++;
        split_words(line, words);
        if (words.size() > 0) return 1;
      end
      return 0;
    endfunction

    function void close();
      $fclose(fd);
    endfunction

    function void error(string message);
      report_error($sformatf("%s:%0d: %s", path, line_number, message));
    endfunction
  endclass

  // CRC-16-CCITT, polynomial 0x1021, init 0xFFFF, MSB first, no reflection
  function automatic logic [CRC_W-1:0] crc16_bit(logic [CRC_W-1:0] crc, logic data_bit);
    logic feedback = crc[CRC_W-1] ^ data_bit;
    return {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
  endfunction

  function automatic logic [CRC_W-1:0] crc16_frame(logic [LANE_W-1:0] words[FRAME_WORDS]);
    logic [CRC_W-1:0] crc = CRC_INIT;
    for (int w = 0; w < FRAME_WORDS; w++) begin
      logic [LANE_W-1:0] word = words[w];
      if (w == FRAME_WORDS - 1) word[LANE_W-1-:CTRL_W] = '0;
      for (int b = LANE_W - 1; b >= 0; b--) crc = crc16_bit(crc, word[b]);
    end
    return crc;
  endfunction

  function automatic bit crc16_self_check();
    string text = "123456789";
    logic [CRC_W-1:0] crc = CRC_INIT;
    for (int i = 0; i < text.len(); i++) begin
      logic [7:0] character = text.getc(i);
      for (int b = 7; b >= 0; b--) crc = crc16_bit(crc, character[b]);
    end
    if (crc != 16'h29B1) begin
      report_error($sformatf("CRC self check gives %04h for \"123456789\", expected 29b1", crc));
      return 0;
    end
    return 1;
  endfunction

  // Case folder from +case, with the random seed taken from +seed
  function automatic string open_case();
    string dir;
    int unsigned seed = 1;

    if (!$value$plusargs("case=%s", dir)) begin
      report_error("no +case=<dir> given");
      finish_case();
    end
    case_name = dir;
    for (int i = dir.len() - 1; i >= 0; i--) begin
      if (dir.getc(i) == "/" && i < dir.len() - 1) begin
        case_name = dir.substr(i + 1, dir.len() - 1);
        break;
      end
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    if (!crc16_self_check()) finish_case();
    return dir;
  endfunction

  `include "tb_case.svh"
  `include "tb_cover.svh"
  `include "tb_link_source.svh"
  `include "tb_marker_driver.svh"
  `include "tb_trigger_sink.svh"
  `include "tb_irq_check.svh"
  `include "tb_axi_host.svh"
  `include "tb_env.svh"

  /* verilator lint_on WIDTHEXPAND */

endpackage
