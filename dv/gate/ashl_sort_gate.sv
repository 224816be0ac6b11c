// Sorter netlist behind the RTL ports, for gate-level simulation only
module ashl_sort
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_obj_if.snk obj,
    ashl_load_if.sort load,
    ashl_sorted_if.src sorted
);

  ashl_sort_netlist u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dp_rst_ni         (dp_rst_ni),
      .\obj.valid        (obj.valid),
      .\obj.sof          (obj.sof),
      .\obj.eof          (obj.eof),
      .\obj.word         (obj.word),
      .\obj.ctx          (obj.ctx),
      .\obj.obj          (obj.obj),
      .\load.request     (load.request),
      .\load.rdata_sort  (load.rdata_sort),
      .\load.rcheck_sort (load.rcheck_sort),
      .\sorted.valid     (sorted.valid),
      .\sorted.ctx       (sorted.ctx),
      .\sorted.top       (sorted.top),
      .\sorted.sum       (sorted.sum),
      .\sorted.count     (sorted.count)
  );

endmodule
