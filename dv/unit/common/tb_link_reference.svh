// Frame CRC reference and random numbers for the link benches

  // Keep these loops in class methods, so Verilator does not unroll them at every call
  class crc_ref;
    static function bit [15:0] update(bit [15:0] crc, bit [63:0] data, int width);
      for (int i = width - 1; i >= 0; i--) begin
        bit feedback;
        feedback = crc[15] ^ data[i];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= 16'h1021;
      end
      return crc;
    endfunction

    static function bit [15:0] frame(bit [63:0] words[ashl_pkg::FRAME_WORDS]);
      bit [15:0] crc;
      crc = ashl_pkg::CRC_INIT;
      for (int w = 0; w < ashl_pkg::FRAME_WORDS; w++) begin
        bit [63:0] word;
        word = words[w];
        if (w == ashl_pkg::FRAME_WORDS - 1) word[63:48] = '0;
        crc = update(crc, word, 64);
      end
      return crc;
    endfunction
  endclass

  // Deterministic random numbers (xorshift64*)
  class xorshift;
    bit [63:0] rng_state;

    function new(bit [63:0] seed = 64'h2545_F491_4F6C_DD1D);
      rng_state = seed;
    endfunction

    function bit [63:0] rnd64();
      rng_state ^= rng_state >> 12;
      rng_state ^= rng_state << 25;
      rng_state ^= rng_state >> 27;
      return rng_state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int rnd(int limit);
      return int'(rnd64() % 64'(limit));
    endfunction

    function int rnd_range(int low, int high);
      return low + rnd(high - low + 1);
    endfunction
  endclass
