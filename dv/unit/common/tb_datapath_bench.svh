// Clock, resets and a quiet object bus of the benches fed by the receiver

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic dp_rst_ni = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // obj_bus must be declared by the bench ahead of the include
  task automatic start_bench();
    obj_bus.valid = 1'b0;
    obj_bus.sof   = 1'b0;
    obj_bus.eof   = 1'b0;
    obj_bus.word  = '0;
    obj_bus.ctx   = '0;
    obj_bus.obj   = '0;
    repeat (4) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);
    dp_rst_ni = 1'b1;
  endtask
