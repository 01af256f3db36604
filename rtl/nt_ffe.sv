// =============================================================================
// nt_ffe.sv : 24-tap polyphase feed-forward equalizer
// =============================================================================

module nt_ffe
  import nt_pkg::*;
  import nt_ffe_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  sample_t  [N_SYM-1:0] i_word,
    input  logic                 i_valid,
    input  coef_t                i_coef_next,
    output ffe_out_t [N_SYM-1:0] o_y,
    output logic                 o_valid,
    output coef_t                o_coef_next
);

  localparam int GROUPS = N_SYM / GROUP;
  localparam int LATENCY = 6;
  localparam int EXT = N_SYM + TAIL;
  localparam int LEVELS_FIRST = 6;
  localparam int LEVELS_ALL = csa_depth(PP_ROWS);
  localparam int ROWS_MID = csa_rows(PP_ROWS, LEVELS_FIRST);

  // Sign bits of the rows are inverted, so every row is a positive number and
  // needs no sign extension. The constant row takes back the 2^(MULT_W-1) of
  // each inverted sign and adds the rounding half.
  localparam int SIGN_BIAS = NT_TAPS * ((1 << (MULT_W - 1)) + (1 << (MULT_W - 1 + DIGIT_SHIFT)) +
                                        (1 << (MULT_W - 1 + 2 * DIGIT_SHIFT)));
  localparam row_t CONST_ROW = row_t'((1 << (FFE_SHIFT - 1)) - SIGN_BIAS);

  localparam logic signed [ROUND_W-1:0] Y_MAX = ROUND_W'((1 << (Y_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] Y_MIN = ROUND_W'(-(1 << (Y_W - 1)));

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[LATENCY-1];

  // ===========================================================================
  // Coefficient set pipeline
  // ===========================================================================
  // coef_r holds the set of the word on i_word. The set leaves on
  // o_coef_next one cycle ahead of its word on o_y.
  coef_t coef_r;
  coef_t coef_pipe_r[LATENCY-1];

  always_ff @(posedge i_clk) begin
    coef_r         <= i_coef_next;
    coef_pipe_r[0] <= coef_r;
    for (int stage = 1; stage < LATENCY - 1; stage++) coef_pipe_r[stage] <= coef_pipe_r[stage-1];
  end

  assign o_coef_next = coef_pipe_r[LATENCY-2];

  // ===========================================================================
  // Stage 1: tap multiples
  // ===========================================================================
  // One copy per group of phases keeps the tap fan-out down. The copies are
  // identical, so keep stops synthesis from merging them.
  tap_mult_t mult_nxt[NT_TAPS];
  (* keep *)tap_mult_t mult_r  [ GROUPS] [NT_TAPS];

  always_comb begin
    for (int k = 0; k < NT_TAPS; k++) begin
      mult_nxt[k].c  = coef_r.ffe[k];
      mult_nxt[k].c3 = (MULT_W'(coef_r.ffe[k]) <<< 1) + MULT_W'(coef_r.ffe[k]);
      mult_nxt[k].cn = -NEG_W'(coef_r.ffe[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) mult_r[group] <= mult_nxt;
  end

  // ===========================================================================
  // Stage 1: Booth digits and tail
  // ===========================================================================
  // The tail holds the last TAIL digits of the valid sample stream. It is a
  // loop state, so it resets to zero digits and loads only from valid words.
  booth_t            digit_r  [N_SYM];
  booth_t [TAIL-1:0] tail_r;
  booth_t            ext_digit[  EXT];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SYM; i++) digit_r[i] <= booth_encode(i_word[i]);
  end

  always_comb begin
    for (int i = 0; i < TAIL; i++) ext_digit[i] = tail_r[i];
    for (int i = 0; i < N_SYM; i++) ext_digit[TAIL+i] = digit_r[i];
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < TAIL; i++) begin
      if (!i_rst_n) tail_r[i] <= '0;
      else if (valid_r[0]) tail_r[i] <= ext_digit[N_SYM+i];
    end
  end

  // ===========================================================================
  // Stage 2: partial products and first compressor levels
  // ===========================================================================
  // Rows are ordered by digit so that each triple of the first level has
  // aligned bit ranges. The +1 of an inverted low digit rides in the empty
  // low bits of the top-digit row of the same tap.
  row_t mid_nxt[N_SYM][ROWS_MID];
  row_t mid_r  [N_SYM][ROWS_MID];

  always_comb begin
    for (int j = 0; j < N_SYM; j++) begin
      pp_rows_t                 rows;
      tap_mult_t                mult;
      booth_t                   digit;
      logic signed [MULT_W-1:0] times1;
      logic signed [MULT_W-1:0] times2;
      logic signed [MULT_W-1:0] times4;
      logic signed [MULT_W-1:0] minus1;
      logic signed [MULT_W-1:0] minus2;
      logic        [MULT_W-1:0] low_pp;
      logic        [MULT_W-1:0] top_pp;

      for (int k = 0; k < NT_TAPS; k++) begin
        mult   = mult_r[j/GROUP][k];
        digit  = ext_digit[j-k+TAIL];
        times1 = MULT_W'(mult.c);
        times2 = times1 <<< 1;
        times4 = times1 <<< 2;
        minus1 = MULT_W'(mult.cn);
        minus2 = minus1 <<< 1;

        // Low digits: select the magnitude, invert for a negative digit
        for (int d = 0; d < LOW_DIGITS; d++) begin
          low_pp = ({MULT_W{digit.low[d].mag[0]}} & times1) |
                   ({MULT_W{digit.low[d].mag[1]}} & times2) |
                   ({MULT_W{digit.low[d].mag[2]}} & mult.c3) |
                   ({MULT_W{digit.low[d].mag[3]}} & times4);
          low_pp = low_pp ^ {MULT_W{digit.low[d].neg}};
          rows[d*NT_TAPS+k] = row_t'({~low_pp[MULT_W-1], low_pp[MULT_W-2:0]}) << (d * DIGIT_SHIFT);
        end

        // Top digit: signed multiples, no inversion
        top_pp = ({MULT_W{digit.top.plus1}} & times1) |
                 ({MULT_W{digit.top.plus2}} & times2) |
                 ({MULT_W{digit.top.minus1}} & minus1) |
                 ({MULT_W{digit.top.minus2}} & minus2);
        rows[LOW_DIGITS*NT_TAPS+k] =
            (row_t'({~top_pp[MULT_W-1], top_pp[MULT_W-2:0]}) << (LOW_DIGITS * DIGIT_SHIFT)) |
            (row_t'(digit.low[1].neg) << DIGIT_SHIFT) | row_t'(digit.low[0].neg);
      end
      rows[PP_ROWS-1] = CONST_ROW;

      rows = csa_reduce(rows, 0, LEVELS_FIRST);
      for (int r = 0; r < ROWS_MID; r++) mid_nxt[j][r] = rows[r];
    end
  end

  always_ff @(posedge i_clk) mid_r <= mid_nxt;

  // ===========================================================================
  // Stage 3: remaining compressor levels
  // ===========================================================================
  row_t pair_nxt[N_SYM][2];
  row_t pair_r  [N_SYM][2];

  always_comb begin
    for (int j = 0; j < N_SYM; j++) begin
      pp_rows_t rows;
      rows = '{default: '0};
      for (int r = 0; r < ROWS_MID; r++) rows[r] = mid_r[j][r];
      rows = csa_reduce(rows, LEVELS_FIRST, LEVELS_ALL);
      pair_nxt[j][0] = rows[0];
      pair_nxt[j][1] = rows[1];
    end
  end

  always_ff @(posedge i_clk) pair_r <= pair_nxt;

  // ===========================================================================
  // Stage 4: carry-propagate add
  // ===========================================================================
  // The sum already holds the rounding half
  row_t sum_r[N_SYM];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_SYM; j++) sum_r[j] <= pair_r[j][0] + pair_r[j][1];
  end

  // ===========================================================================
  // Stage 5: round half away from zero
  // ===========================================================================
  // A negative sum exactly on the half was rounded up by the added half, so
  // it takes one off.
  logic signed [ROUND_W-1:0] rounded_r[N_SYM];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_SYM; j++) begin
      logic signed [ROUND_W-1:0] scaled;
      logic                      tie_down;
      scaled   = sum_r[j][SUM_W-1:FFE_SHIFT];
      tie_down = (sum_r[j][FFE_SHIFT-1:0] == '0) && (sum_r[j][SUM_W-1] || (scaled == '0));
      rounded_r[j] <= scaled - ROUND_W'(tie_down);
    end
  end

  // ===========================================================================
  // Stage 6: saturate
  // ===========================================================================
  ffe_out_t [N_SYM-1:0] y_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_SYM; j++) begin
      if (rounded_r[j] > Y_MAX) y_r[j] <= ffe_out_t'(Y_MAX);
      else if (rounded_r[j] < Y_MIN) y_r[j] <= ffe_out_t'(Y_MIN);
      else y_r[j] <= ffe_out_t'(rounded_r[j]);
    end
  end

  assign o_y = y_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % GROUP == 0)
    else $fatal(1, "nt_ffe: N_SYM must be a multiple of %0d", GROUP);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[0] |=> $stable(tail_r));
`endif

endmodule
