// Flat port bundle of ashl_bdt_top as seen from the testbench
interface tb_bdt_if (
    input logic clk_i
);
  import ashl_pkg::*;

  logic                        rst_ni;

  logic [NUM_LANES*LANE_W-1:0] link_data_i;
  logic [       NUM_LANES-1:0] link_valid_i;
  logic [       NUM_LANES-1:0] link_sof_i;
  logic                        marker_i;
  logic [           XID_W-1:0] marker_xid_i;
  logic [        NUM_VETO-1:0] veto_i;

  logic                        dec_valid_o;
  logic [      DEC_WORD_W-1:0] dec_word_o;
  logic                        mon_valid_o;
  logic                        mon_sop_o;
  logic [           MON_W-1:0] mon_data_o;
  logic                        irq_o;

  logic                        s_axi_awvalid;
  logic                        s_axi_awready;
  logic [      AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [                 2:0] s_axi_awprot;
  logic                        s_axi_wvalid;
  logic                        s_axi_wready;
  logic [      AXI_DATA_W-1:0] s_axi_wdata;
  logic [    AXI_DATA_W/8-1:0] s_axi_wstrb;
  logic                        s_axi_bvalid;
  logic                        s_axi_bready;
  logic [                 1:0] s_axi_bresp;
  logic                        s_axi_arvalid;
  logic                        s_axi_arready;
  logic [      AXI_ADDR_W-1:0] s_axi_araddr;
  logic [                 2:0] s_axi_arprot;
  logic                        s_axi_rvalid;
  logic                        s_axi_rready;
  logic [      AXI_DATA_W-1:0] s_axi_rdata;
  logic [                 1:0] s_axi_rresp;

endinterface
