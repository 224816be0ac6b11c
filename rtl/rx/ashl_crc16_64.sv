// CRC-16-CCITT over one 64-bit word, MSB first
module ashl_crc16_64
  import ashl_pkg::*;
(
    input  logic [ CRC_W-1:0] crc_i,
    input  logic [LANE_W-1:0] data_i,
    output logic [ CRC_W-1:0] crc_o
);

  // Unrolled serial update
  always_comb begin
    logic [CRC_W-1:0] state;
    logic feedback;

    state = crc_i;
    for (int i = LANE_W - 1; i >= 0; i--) begin
      feedback = state[CRC_W-1] ^ data_i[i];
      state = {state[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    crc_o = state;
  end

endmodule
