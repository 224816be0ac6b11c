// Window item of one engine, both banks
module ashl_tree_window
  import ashl_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     load_wr_i,
    input  logic                     load_bank_i,
    input  logic     [WORD_CW_W-1:0] load_word_i,
    output logic     [WORD_CW_W-1:0] read_word_o,
    output windows_t [          1:0] windows_o,
    output logic                     sbe_o      [2],
    output logic                     dbe_o      [2]
);

  logic [WORD_CW_W-1:0] window_word [2];
  logic                 read_bank_q;

  always_ff @(posedge clk_i) begin
    if (load_wr_i) begin
      window_word[load_bank_i] <= load_word_i;
    end
  end

  // Read-back with the memories
  // We register only the bank, because a window write never comes in the same
  // cycle as a read.
  always_ff @(posedge clk_i) begin
    read_bank_q <= load_bank_i;
  end

  assign read_word_o = window_word[read_bank_q];

  // We decode both banks all the time, because the broadcast filters each
  // crossing with the windows of its bank.
  for (genvar b = 0; b < 2; b++) begin : g_window
    logic [ITEM_W-1:0] data;
    logic              sbe;
    logic              dbe;
    logic              unused_data;

    ashl_secded_dec #(
        .DATA_W(ITEM_W)
    ) u_dec (
        .data_i (window_word[b][ITEM_W-1:0]),
        .check_i(window_word[b][WORD_CW_W-1:ITEM_W]),
        .data_o (data),
        .sbe_o  (sbe),
        .dbe_o  (dbe)
    );

    assign unused_data = ^{data[31], data[23:22], data[15], data[7:6]};

    always_ff @(posedge clk_i) begin
      windows_o[b].base_a <= data[5:0];
      windows_o[b].len_a  <= data[14:8];
      windows_o[b].base_b <= data[21:16];
      windows_o[b].len_b  <= data[30:24];
      sbe_o[b]            <= sbe;
      dbe_o[b]            <= dbe;
    end
  end

endmodule
