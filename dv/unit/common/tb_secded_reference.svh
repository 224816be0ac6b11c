// Reference SECDED check bits, from the code definition

  function automatic logic [ashl_pkg::CHECK_W-1:0] secded_check(
      logic [ashl_pkg::PAIR_W-1:0] data, int unsigned width = ashl_pkg::ITEM_W);
    logic [ashl_pkg::CHECK_W-1:0] check = '0;
    int unsigned position = 3;
    for (int unsigned i = 0; i < width; i++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int j = 0; j < 6; j++) if (((position >> j) & 1) != 0) check[j] ^= data[i];
      check[6] ^= data[i];
      position++;
    end
    for (int j = 0; j < 6; j++) check[6] ^= check[j];
    return check;
  endfunction

  // Any data width up to 256 bits, with r Hamming bits below the overall parity
  function automatic logic [15:0] secded_check_wide(logic [255:0] data, int unsigned width);
    logic [15:0] check = '0;
    int unsigned hamming = 1;
    int unsigned position = 3;
    while ((1 << hamming) < width + hamming + 1) hamming++;
    for (int unsigned i = 0; i < width; i++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int j = 0; j < hamming; j++) if (((position >> j) & 1) != 0) check[j] ^= data[i];
      check[hamming] ^= data[i];
      position++;
    end
    for (int j = 0; j < hamming; j++) check[hamming] ^= check[j];
    return check;
  endfunction
