// One lane of the playback injector
module ashl_mon_play_lane
  import ashl_pkg::*;
#(
    localparam int unsigned ADDR_W = $clog2(PB_LANE_WORDS)
) (
    input  logic              clk_i,
    input  logic              ram_en_i,
    input  logic              ram_we_i,
    input  logic [ADDR_W-1:0] ram_addr_i,
    input  logic [LANE_W-1:0] ram_wdata_i,
    input  logic              xid_write_i,
    input  logic [ XID_W-1:0] xid_i,
    input  logic              crc_first_i,
    input  logic              crc_write_i,
    output logic [LANE_W-1:0] word_o
);

  localparam int unsigned CTRL_LSB = LANE_W - CTRL_W;
  localparam int unsigned XID_LSB = OBJ_W;

  // Frame image
  logic [LANE_W-1:0] ram_rdata;

  ashl_ram_sp #(
      .DEPTH(PB_LANE_WORDS),
      .WIDTH(LANE_W)
  ) u_image (
      .clk_i  (clk_i),
      .en_i   (ram_en_i),
      .we_i   (ram_we_i),
      .addr_i (ram_addr_i),
      .wdata_i(ram_wdata_i),
      .rdata_o(ram_rdata)
  );

  // Crossing ID into word 0
  logic [LANE_W-1:0] word_q;

  always_ff @(posedge clk_i) begin
    word_q <= ram_rdata;
    if (xid_write_i) begin
      word_q[XID_LSB+:XID_W] <= xid_i;
    end
  end

  // CRC with its field zeroed
  logic [ CRC_W-1:0] crc_q;
  logic [ CRC_W-1:0] crc_in;
  logic [LANE_W-1:0] crc_data;
  logic [ CRC_W-1:0] crc_next;

  assign crc_in   = crc_first_i ? CRC_INIT : crc_q;
  assign crc_data = crc_write_i ? {{CRC_W{1'b0}}, word_q[CTRL_LSB-1:0]} : word_q;

  ashl_crc16_64 u_crc (
      .crc_i (crc_in),
      .data_i(crc_data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i) begin
    crc_q  <= crc_next;
    word_o <= crc_write_i ? {crc_next, word_q[CTRL_LSB-1:0]} : word_q;
  end

endmodule
