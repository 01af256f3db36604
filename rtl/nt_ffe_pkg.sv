// =============================================================================
// nt_ffe_pkg.sv : FFE Booth digits, tap multiples and sizes
// =============================================================================

package nt_ffe_pkg;

  import nt_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int TAIL = NT_TAPS - 1;  // samples reaching back into the previous word
  localparam int LOW_DIGITS = 2;  // radix-8 digits with magnitude up to 4
  localparam int DIGIT_SHIFT = 3;  // radix-8 digit weight
  localparam int MULT_W = TAP_W + 2;  // signed width of 3c, 4c and -2c
  localparam int NEG_W = TAP_W + 1;  // signed width of -c
  localparam int SUM_W = 23;  // exact FFE sum
  localparam int ROUND_W = SUM_W - FFE_SHIFT;
  localparam int PP_ROWS = 3 * NT_TAPS + 1;  // partial products plus the constant row
  localparam int GROUP = 16;  // phases sharing one copy of the tap multiples

  // ===========================================================================
  // Types
  // ===========================================================================
  // Low digit: sign and one-hot magnitude (bit n set for magnitude n+1)
  typedef struct packed {
    logic       neg;
    logic [3:0] mag;
  } booth_low_t;

  // Top digit of a signed 8-bit sample lies in -2..+2
  typedef struct packed {
    logic minus2;
    logic minus1;
    logic plus2;
    logic plus1;
  } booth_top_t;

  typedef struct packed {
    booth_top_t                  top;
    booth_low_t [LOW_DIGITS-1:0] low;
  } booth_t;

  // Multiples of one tap shared by a group of phases
  typedef struct packed {
    tap_t                     c;
    logic signed [MULT_W-1:0] c3;
    logic signed [NEG_W-1:0]  cn;
  } tap_mult_t;

  typedef logic [SUM_W-1:0] row_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Rows left after a number of 3:2 levels
  function automatic int csa_rows(input int rows_in, input int levels);
    int rows;
    rows = rows_in;
    for (int level = 0; level < levels; level++) rows = rows - rows / 3;
    return rows;
  endfunction

  // Levels needed to reach two rows
  function automatic int csa_depth(input int rows_in);
    int rows;
    int levels;
    rows   = rows_in;
    levels = 0;
    while (rows > 2) begin
      rows   = rows - rows / 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  // Radix-8 digit from bits 3i+2 .. 3i-1 of the sample
  function automatic booth_low_t booth_low(input logic [3:0] bits);
    booth_low_t digit;
    digit = '0;
    unique case (bits)
      4'b0000, 4'b1111: digit = '0;
      4'b0001, 4'b0010: digit.mag = 4'b0001;
      4'b0011, 4'b0100: digit.mag = 4'b0010;
      4'b0101, 4'b0110: digit.mag = 4'b0100;
      4'b0111:          digit.mag = 4'b1000;
      4'b1000:          digit = '{neg: 1'b1, mag: 4'b1000};
      4'b1001, 4'b1010: digit = '{neg: 1'b1, mag: 4'b0100};
      4'b1011, 4'b1100: digit = '{neg: 1'b1, mag: 4'b0010};
      4'b1101, 4'b1110: digit = '{neg: 1'b1, mag: 4'b0001};
    endcase
    return digit;
  endfunction

  // Top digit from sample bits 7, 6 and 5 (bit 8 is the sign copy)
  function automatic booth_top_t booth_top(input logic [2:0] bits);
    booth_top_t digit;
    digit = '0;
    unique case (bits)
      3'b000, 3'b111: digit = '0;
      3'b001, 3'b010: digit.plus1 = 1'b1;
      3'b011:         digit.plus2 = 1'b1;
      3'b100:         digit.minus2 = 1'b1;
      3'b101, 3'b110: digit.minus1 = 1'b1;
    endcase
    return digit;
  endfunction

  function automatic booth_t booth_encode(input sample_t sample);
    booth_t digits;
    digits.low[0] = booth_low({sample[2:0], 1'b0});
    digits.low[1] = booth_low(sample[5:2]);
    digits.top    = booth_top(sample[7:5]);
    return digits;
  endfunction

endpackage
