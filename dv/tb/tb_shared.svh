// Run state, reports, case files, CRC and AXI4-Lite access of the top-level testbenches

// Inputs change at the falling edge and outputs are read SETTLE_PS later, so
// combinational ready paths have settled and nothing races the rising edge.
localparam int unsigned CLK_HALF_PS = 1136;
localparam int unsigned SETTLE_PS = 400;

localparam int unsigned INITIAL_RESET_CYCLES = 10;
localparam int unsigned MAX_ERRORS = 20;
localparam int unsigned AXI_TIMEOUT = 1000;

localparam logic [1:0] RESP_OKAY = 2'd0;

// Run state shared by every class
longint now_cycle;
int unsigned error_count;
string first_error = "";
string case_name = "unnamed";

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
function automatic logic [15:0] crc16_bit(logic [15:0] crc, logic data_bit);
  logic feedback = crc[15] ^ data_bit;
  return {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
endfunction

// Over the 11 words of a link or track frame, with bits 63:48 of word 10 taken as zero
function automatic logic [15:0] crc16_frame(logic [63:0] words[11]);
  logic [15:0] crc = 16'hFFFF;
  for (int w = 0; w < 11; w++) begin
    logic [63:0] word = words[w];
    if (w == 10) word[63:48] = '0;
    for (int b = 63; b >= 0; b--) crc = crc16_bit(crc, word[b]);
  end
  return crc;
endfunction

function automatic bit crc16_self_check();
  string text = "123456789";
  logic [15:0] crc = 16'hFFFF;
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

// One host access with its expected response, as read from a case file
class tb_bus_op;
  int line_number;
  string text;
  logic [15:0] addr;
  logic [31:0] data;
  logic [31:0] mask;
  logic [1:0] resp;
  longint presented = -1;
  longint accepted = -1;
  longint responded = -1;

  // Must be accepted in the cycle it is presented
  virtual function bit prompt();
    return 0;
  endfunction
endclass

// AXI4-Lite master and reset driver on the flat ports of a top. The write and read tasks return
// in the cycle in which the response was taken, and end_access closes the access there.
class tb_axi_port #(
    type VIF = int
);
  VIF vif;

  // Last cycle of the previous operation
  longint done_cycle = -1;

  function new(VIF vif);
    this.vif = vif;
  endfunction

  protected function void idle_bus();
    vif.s_axi_awvalid = 0;
    vif.s_axi_awaddr  = '0;
    vif.s_axi_awprot  = '0;
    vif.s_axi_wvalid  = 0;
    vif.s_axi_wdata   = '0;
    vif.s_axi_wstrb   = '0;
    vif.s_axi_bready  = 0;
    vif.s_axi_arvalid = 0;
    vif.s_axi_araddr  = '0;
    vif.s_axi_arprot  = '0;
    vif.s_axi_rready  = 0;
  endfunction

  protected task wait_until(longint cycle);
    while (now_cycle < cycle) @(negedge vif.clk_i);
  endtask

  virtual function string where(tb_bus_op op);
    return $sformatf("line %0d '%s'", op.line_number, op.text);
  endfunction

  // rst_ni low from this cycle for the given number of cycles
  protected task hold_reset(int cycles);
    vif.rst_ni = 0;
    idle_bus();
    repeat (cycles) @(negedge vif.clk_i);
    done_cycle = now_cycle - 1;
    vif.rst_ni = 1;
  endtask

  protected task end_access();
    done_cycle = now_cycle;
    @(negedge vif.clk_i);
    idle_bus();
  endtask

  // Address and data presented together, and bready raised delay cycles after both are taken.
  // The effect cycle is the one after the write was accepted.
  protected task write(tb_bus_op op, int delay, output bit taken, output longint effect_cycle);
    bit address_done = 0;
    bit data_done = 0;
    int cycles = 0;

    vif.s_axi_awvalid = 1;
    vif.s_axi_awaddr  = op.addr;
    vif.s_axi_awprot  = '0;
    vif.s_axi_wvalid  = 1;
    vif.s_axi_wdata   = op.data;
    vif.s_axi_wstrb   = '1;
    vif.s_axi_bready  = 0;
    op.presented      = now_cycle;

    forever begin
      bit address_fire;
      bit data_fire;
      #(SETTLE_PS);
      address_fire = vif.s_axi_awvalid && vif.s_axi_awready;
      data_fire = vif.s_axi_wvalid && vif.s_axi_wready;
      if ((address_fire || address_done) && (data_fire || data_done) && op.accepted < 0)
        op.accepted = now_cycle;
      if (vif.s_axi_bvalid && op.responded < 0) op.responded = now_cycle;
      if (op.prompt() && cycles == 0 && !(address_fire && data_fire))
        report_error($sformatf("%s: not accepted in the cycle it was presented", where(op)));
      if (vif.s_axi_bvalid && !(address_done && data_done))
        report_error($sformatf("%s: bvalid before address and data were accepted", where(op)));
      if (vif.s_axi_bvalid && vif.s_axi_bready) break;
      if (++cycles > AXI_TIMEOUT) begin
        report_error($sformatf("%s: no write response within %0d cycles", where(op), AXI_TIMEOUT));
        break;
      end
      @(negedge vif.clk_i);
      if (address_fire) begin
        vif.s_axi_awvalid = 0;
        address_done = 1;
      end
      if (data_fire) begin
        vif.s_axi_wvalid = 0;
        data_done = 1;
      end
      if ((address_fire || data_fire) && address_done && data_done) effect_cycle = now_cycle;
      if (address_done && data_done) begin
        if (delay == 0) vif.s_axi_bready = 1;
        else delay--;
      end
    end

    taken = vif.s_axi_bvalid && vif.s_axi_bready;
    if (taken && vif.s_axi_bresp != op.resp)
      report_error($sformatf("%s: bresp %0d, expected %0d", where(op), vif.s_axi_bresp, op.resp));
  endtask

  // Address presented, and rready raised delay cycles after it is taken. A refused read is
  // checked for its response alone.
  protected task read(tb_bus_op op, int delay, output bit answered);
    bit address_done = 0;
    int cycles = 0;

    answered = 0;
    vif.s_axi_arvalid = 1;
    vif.s_axi_araddr  = op.addr;
    vif.s_axi_arprot  = '0;
    vif.s_axi_rready  = 0;
    op.presented      = now_cycle;

    forever begin
      bit address_fire;
      #(SETTLE_PS);
      address_fire = vif.s_axi_arvalid && vif.s_axi_arready;
      if (address_fire && op.accepted < 0) op.accepted = now_cycle;
      if (vif.s_axi_rvalid && op.responded < 0) op.responded = now_cycle;
      if (op.prompt() && cycles == 0 && !address_fire)
        report_error($sformatf("%s: not accepted in the cycle it was presented", where(op)));
      if (vif.s_axi_rvalid && !address_done)
        report_error($sformatf("%s: rvalid before the address was accepted", where(op)));
      if (vif.s_axi_rvalid && vif.s_axi_rready) begin
        answered = 1;
        break;
      end
      if (++cycles > AXI_TIMEOUT) begin
        report_error($sformatf("%s: no read response within %0d cycles", where(op), AXI_TIMEOUT));
        break;
      end
      @(negedge vif.clk_i);
      if (address_fire) begin
        vif.s_axi_arvalid = 0;
        address_done = 1;
      end
      if (address_done) begin
        if (delay == 0) vif.s_axi_rready = 1;
        else delay--;
      end
    end

    if (answered) begin
      if (vif.s_axi_rresp != op.resp)
        report_error($sformatf("%s: rresp %0d, expected %0d", where(op), vif.s_axi_rresp, op.resp));
      else if ((vif.s_axi_rdata & op.mask) != (op.data & op.mask))
        report_error($sformatf(
                     "%s: read %08h, expected %08h under mask %08h",
                     where(
                         op
                     ),
                     vif.s_axi_rdata,
                     op.data,
                     op.mask
                     ));
    end
  endtask
endclass

// Case run with a cycle watchdog, the base of every environment
virtual class tb_run #(
    type VIF = int
);
  pure virtual function bit load();
  pure virtual task run();
  pure virtual function void finish();
  pure virtual function longint cycle_bound();

  // Run the loaded case to its end, or stop it at its cycle bound
  task run_case(VIF vif);
    longint limit = cycle_bound();
    fork
      forever begin
        @(negedge vif.clk_i);
        if (now_cycle > limit) begin
          report_error($sformatf("watchdog: case did not end within %0d cycles", limit));
          finish();
        end
      end
    join_none
    run();
    finish();
  endtask
endclass
