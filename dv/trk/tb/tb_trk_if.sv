// Flat port bundle of ashl_trk_top as seen from the testbench
interface tb_trk_if (
    input logic clk_i
);
  logic             rst_ni;

  logic [16*64-1:0] link_data_i;
  logic [     15:0] link_valid_i;
  logic [     15:0] link_sof_i;
  logic             marker_i;
  logic [     11:0] marker_xid_i;

  logic [ 2*64-1:0] trk_data_o;
  logic [      1:0] trk_valid_o;
  logic [      1:0] trk_sof_o;
  logic             irq_o;

  logic             s_axi_awvalid;
  logic             s_axi_awready;
  logic [     15:0] s_axi_awaddr;
  logic [      2:0] s_axi_awprot;
  logic             s_axi_wvalid;
  logic             s_axi_wready;
  logic [     31:0] s_axi_wdata;
  logic [      3:0] s_axi_wstrb;
  logic             s_axi_bvalid;
  logic             s_axi_bready;
  logic [      1:0] s_axi_bresp;
  logic             s_axi_arvalid;
  logic             s_axi_arready;
  logic [     15:0] s_axi_araddr;
  logic [      2:0] s_axi_arprot;
  logic             s_axi_rvalid;
  logic             s_axi_rready;
  logic [     31:0] s_axi_rdata;
  logic [      1:0] s_axi_rresp;

endinterface
