// Partial-score output of the cascade build
module ashl_score_part
  import ashl_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        dp_rst_ni,
    input  logic                                        esum_valid_i,
    input  crossing_ctx_t                               esum_ctx_i,
    input  logic                                        base_dbe_i,
    input  logic          [      GEN_W-1:0]             gen_i,
    input  logic          [NUM_CLASSES-1:0][XSUM_W-1:0] xsum_i,
    output logic                                        casc_out_valid_o,
    output logic          [     CASC_W-1:0]             casc_out_data_o
);

  // Beat assembly
  // We send all four sums because the summing chip applies its own class count.
  logic              p1_valid;
  logic              p2_valid;
  logic              p3_valid;
  logic [CASC_W-1:0] p1_beat;
  logic [CASC_W-1:0] p2_beat;
  logic [CASC_W-1:0] p3_beat;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p1_valid <= esum_valid_i;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_beat <= '0;
    p1_beat[XID_W-1:0] <= esum_ctx_i.xid;
    p1_beat[CASC_FLAGS_LSB+:FLAG_W] <=
        (esum_ctx_i.flags | FLAG_W'(base_dbe_i) << FLAG_MODEL) & CASC_SENT_FLAGS;
    p1_beat[CASC_GEN_LSB+:GEN_W] <= gen_i;
  end

  always_comb begin
    p2_beat = '0;
    p2_beat[CASC_BEAT_LSB+:2] = 2'd1;
    p2_beat[XSUM_W-1:0] = xsum_i[0];
    p2_beat[2*XSUM_W-1:XSUM_W] = xsum_i[1];
  end

  always_ff @(posedge clk_i) begin
    p3_beat <= '0;
    p3_beat[CASC_BEAT_LSB+:2] <= 2'd2;
    p3_beat[XSUM_W-1:0] <= xsum_i[2];
    p3_beat[2*XSUM_W-1:XSUM_W] <= xsum_i[3];
  end

  // Partial-score port
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      casc_out_valid_o <= 1'b0;
    end else begin
      casc_out_valid_o <= p1_valid || p2_valid || p3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid) begin
      casc_out_data_o <= p1_beat;
    end else if (p2_valid) begin
      casc_out_data_o <= p2_beat;
    end else begin
      casc_out_data_o <= p3_beat;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Fields not sent
  logic unused_bits;
  assign unused_bits = ^{esum_ctx_i.sbe, esum_ctx_i.bank};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
