// Pipelined divider for the transform ratios, floor(num * 2**16 / den) with
// saturation. After a normalizing stage we run radix-2 SRT with a carry-save
// remainder, so no stage waits on a carry chain. The last stage takes one off
// the quotient when the final remainder is negative, which gives the exact floor.
module ashl_xform_div
  import ashl_pkg::*;
  import ashl_xform_pkg::*;
(
    input  logic                    clk_i,
    input  logic signed [DIV_W-1:0] num_i,
    input  logic signed [DIV_W-1:0] den_i,
    output logic        [OUT_W-1:0] quotient_o,
    output logic                    flag_o
);

  // The remainder is kept in units of 2**-(DIV_W-1) of the normalized divisor, with
  // two guard bits so that twice the remainder cannot wrap.
  localparam int unsigned MAGNITUDE_BITS = DIV_W - 1;
  localparam int unsigned REM_W = DIV_W + 2;
  localparam int unsigned QUOTIENT_W = OUT_W + 1;
  localparam int unsigned ESTIMATE_W = 4;
  localparam int unsigned SHIFT_W = $clog2(MAGNITUDE_BITS);
  localparam int unsigned MID_STAGES = DIV_LAT - 2;

  typedef struct packed {
    logic [REM_W-1:0] residue;
    logic [REM_W-1:0] carry;
    logic [QUOTIENT_W-1:0] quotient;
    logic [QUOTIENT_W-1:0] quotient_less;
  } srt_t;

  typedef struct packed {
    logic zero;
    logic full;
    logic flag;
  } special_t;

  // One SRT digit. The estimate is the top four bits of twice the remainder
  // (residue plus carry, LSB one half). Digits +1, 0 and -1 are picked for
  // estimates of at least 0, exactly -1/2 and at most -1, and the quotient is
  // kept with its minus-one twin so it needs no carry at the end.
  function automatic srt_t srt_step(srt_t state, logic [REM_W-1:0] divisor);
    srt_t next;
    logic [REM_W-1:0] twice_residue;
    logic [REM_W-1:0] twice_carry;
    logic [REM_W-1:0] addend;
    logic [ESTIMATE_W-1:0] estimate;
    logic plus;
    logic minus;

    twice_residue = {state.residue[REM_W-2:0], 1'b0};
    twice_carry = {state.carry[REM_W-2:0], 1'b0};
    estimate = twice_residue[REM_W-1-:ESTIMATE_W] + twice_carry[REM_W-1-:ESTIMATE_W];
    plus = !estimate[ESTIMATE_W-1];
    minus = estimate[ESTIMATE_W-1] && (estimate != '1);
    addend = plus ? ~divisor : (minus ? divisor : '0);

    next.residue = twice_residue ^ twice_carry ^ addend;
    next.carry = {
      (twice_residue[REM_W-2:0] & twice_carry[REM_W-2:0])
                 | (twice_residue[REM_W-2:0] & addend[REM_W-2:0])
                 | (twice_carry[REM_W-2:0] & addend[REM_W-2:0]),
      plus
    };

    if (plus) begin
      next.quotient = {state.quotient[QUOTIENT_W-2:0], 1'b1};
      next.quotient_less = {state.quotient[QUOTIENT_W-2:0], 1'b0};
    end else if (minus) begin
      next.quotient = {state.quotient_less[QUOTIENT_W-2:0], 1'b1};
      next.quotient_less = {state.quotient_less[QUOTIENT_W-2:0], 1'b0};
    end else begin
      next.quotient = {state.quotient[QUOTIENT_W-2:0], 1'b0};
      next.quotient_less = {state.quotient_less[QUOTIENT_W-2:0], 1'b1};
    end
    return next;
  endfunction

  special_t special_d;
  logic [SHIFT_W-1:0] shift;
  logic [MAGNITUDE_BITS-1:0] num_norm;
  logic [MAGNITUDE_BITS-1:0] den_norm;
  srt_t first;
  srt_t last;
  logic remainder_negative;
  logic [REM_W-1:0] remainder;

  srt_t state_q[MID_STAGES+1];
  logic [REM_W-1:0] divisor_q[MID_STAGES+1];
  special_t special_q[MID_STAGES+1];

  // Out-of-range operands and saturation
  always_comb begin
    special_d = '0;
    if (num_i < 0) begin
      special_d.zero = 1'b1;
      special_d.flag = 1'b1;
    end else if (den_i <= 0) begin
      special_d.full = 1'b1;
      special_d.flag = 1'b1;
    end else if (num_i >= den_i) begin
      special_d.full = 1'b1;
    end
  end

  // Divisor normalization
  always_comb begin
    shift = '0;
    for (int i = 0; i < MAGNITUDE_BITS; i++) begin
      if (den_i[i]) shift = SHIFT_W'(MAGNITUDE_BITS - 1 - i);
    end
  end

  assign den_norm = den_i[MAGNITUDE_BITS-1:0] << shift;
  assign num_norm = num_i[MAGNITUDE_BITS-1:0] << shift;

  // First digit
  assign first = srt_step(
      '{residue: REM_W'(num_norm), carry: '0, quotient: '0, quotient_less: '1}, REM_W'(den_norm)
  );

  always_ff @(posedge clk_i) begin
    state_q[0]   <= first;
    divisor_q[0] <= REM_W'(den_norm);
    special_q[0] <= special_d;
  end

  // Two digits per stage
  for (genvar n = 1; n <= MID_STAGES; n++) begin : g_stage
    always_ff @(posedge clk_i) begin
      state_q[n]   <= srt_step(srt_step(state_q[n-1], divisor_q[n-1]), divisor_q[n-1]);
      divisor_q[n] <= divisor_q[n-1];
      special_q[n] <= special_q[n-1];
    end
  end

  // Last digit and correction
  assign last = srt_step(state_q[MID_STAGES], divisor_q[MID_STAGES]);
  assign remainder = last.residue + last.carry;
  assign remainder_negative = remainder[REM_W-1];

  always_ff @(posedge clk_i) begin
    if (special_q[MID_STAGES].zero) begin
      quotient_o <= '0;
    end else if (special_q[MID_STAGES].full) begin
      quotient_o <= '1;
    end else if (remainder_negative) begin
      quotient_o <= last.quotient_less[OUT_W-1:0];
    end else begin
      quotient_o <= last.quotient[OUT_W-1:0];
    end
    flag_o <= special_q[MID_STAGES].flag;
  end

endmodule
