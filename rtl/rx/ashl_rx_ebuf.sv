// Elastic buffer of one lane
module ashl_rx_ebuf
  import ashl_pkg::*;
#(
    parameter int unsigned PTR_W = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  wr_en_i,
    input  logic [     PTR_W-1:0] wr_base_i,
    input  logic [WORD_IDX_W-1:0] wr_word_i,
    input  logic [ PAYLOAD_W-1:0] wr_payload_i,
    input  logic                  rd_en_i,
    input  logic [     PTR_W-1:0] rd_base_i,
    input  logic [WORD_IDX_W-1:0] rd_word_i,
    output logic [ PAYLOAD_W-1:0] rd_payload_o
);

  localparam int unsigned DEPTH = 2 ** PTR_W;

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PAYLOAD_W-1:0] entry_q[DEPTH];
  logic [DEPTH-1:0] held_q;

  assign wr_ptr = wr_base_i + PTR_W'(wr_word_i);
  assign rd_ptr = rd_base_i + PTR_W'(rd_word_i);

  // Entry storage
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      entry_q[wr_ptr] <= wr_payload_i;
    end
  end

  // We hold an entry from its write until its read, so that a word that never
  // arrives reads as an empty slot.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (wr_en_i && wr_ptr == PTR_W'(e)) begin
          held_q[e] <= 1'b1;
        end else if (rd_en_i && rd_ptr == PTR_W'(e)) begin
          held_q[e] <= 1'b0;
        end
      end
    end
  end

  assign rd_payload_o = held_q[rd_ptr] ? entry_q[rd_ptr] : '0;

endmodule
