// =============================================================================
// nt_mon_chk.sv : auto-locking PRBS checker
// =============================================================================

module nt_mon_chk
  import nt_pkg::*;
#(
    parameter  int N_SYM   = NT_SYMS,
    localparam int N_BIT   = 2 * N_SYM,
    localparam int COUNT_W = 32
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  rate_e               i_rate,
    input  logic  [  N_BIT-1:0] i_bits,
    input  logic                i_valid,
    input  logic                i_enable,
    input  logic                i_pattern,
    input  logic  [        3:0] i_limit,
    input  logic                i_reseed,
    input  logic                i_clr,
    output logic                o_lock,
    output logic                o_lol,
    output logic  [COUNT_W-1:0] o_err_bits,
    output logic  [COUNT_W-1:0] o_err_words,
    output logic  [  N_SYM-1:0] o_sym_err
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int STATE_W = 31;
  localparam int HALF_SYM = N_SYM / 2;
  localparam int HALF_BIT = N_BIT / 2;
  localparam int PRBS15_W = 15;
  localparam int LOCK_WORDS = 4;
  localparam int STREAK_W = $clog2(LOCK_WORDS);
  localparam int WINDOW_W = 4;
  localparam int BAD_W = WINDOW_W + 1;
  localparam int GROUP = 16;
  localparam int N_GROUP = N_BIT / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);
  localparam int WORD_W = $clog2(N_BIT + 1);
  localparam logic [WINDOW_W-1:0] WINDOW_LAST = '1;

  // ===========================================================================
  // Expected word
  // ===========================================================================
  logic               rate_r212;
  logic [  N_BIT-1:0] active_bits;
  logic [STATE_W-1:0] state_r;
  logic [  N_BIT-1:0] expected;
  logic [  N_BIT-1:0] mismatch;
  logic               word_error;
  logic [STATE_W-1:0] received_tail;
  logic [STATE_W-1:0] expected_tail;

  assign rate_r212   = (i_rate == RATE_R212);
  assign active_bits = {{HALF_BIT{rate_r212}}, {HALF_BIT{1'b1}}};

  nt_mon_lfsr #(
      .N_BIT(N_BIT)
  ) u_lfsr (
      .i_state  (state_r),
      .i_pattern(i_pattern),
      .o_bits   (expected)
  );

  assign mismatch = (expected ^ i_bits) & active_bits;
  assign word_error = |mismatch;

  // Last 31 active bits of the received and the predicted word
  assign received_tail = rate_r212 ? i_bits[N_BIT-1-:STATE_W] : i_bits[HALF_BIT-1-:STATE_W];
  assign expected_tail = rate_r212 ? expected[N_BIT-1-:STATE_W] : expected[HALF_BIT-1-:STATE_W];

  // Symbol errors
  for (genvar i = 0; i < N_SYM; i++) begin : g_sym_err
    assign o_sym_err[i] = |mismatch[SYM_W*i+:SYM_W];
  end

  // ===========================================================================
  // Lock state
  // ===========================================================================
  logic                seeded_r;
  logic [STREAK_W-1:0] streak_r;
  logic                lock_r;
  logic                lose;
  logic [WINDOW_W-1:0] window_r;
  logic [   BAD_W-1:0] bad_r;

  logic                active;
  logic [   BAD_W-1:0] bad_sum;
  logic                too_many;
  logic                zero_seed;

  assign active = i_valid && i_enable && !i_reseed;
  assign bad_sum = bad_r + BAD_W'(word_error);
  assign too_many = bad_sum > BAD_W'(i_limit);

  // The loss of lock is flagged in the cycle of the word that causes it, so
  // the interrupt bit is set at the same edge at which the lock falls.
  assign lose = active && lock_r && too_many;

  // An all-zero seed would predict an all-zero stream and lock onto a dead
  // lane, so it leaves the checker unseeded.
  assign zero_seed = i_pattern ? received_tail == '0 : received_tail[STATE_W-1-:PRBS15_W] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= '0;
      seeded_r <= 1'b0;
      streak_r <= '0;
      lock_r   <= 1'b0;
      window_r <= '0;
      bad_r    <= '0;
    end else begin
      if (!i_enable || i_reseed) begin
        seeded_r <= 1'b0;
        streak_r <= '0;
        lock_r   <= 1'b0;
        window_r <= '0;
        bad_r    <= '0;
      end else if (i_valid && lock_r) begin
        if (too_many) begin
          state_r  <= received_tail;
          seeded_r <= !zero_seed;
          lock_r   <= 1'b0;
          window_r <= '0;
          bad_r    <= '0;
        end else begin
          state_r  <= expected_tail;
          window_r <= window_r + 1'b1;
          bad_r    <= (window_r == WINDOW_LAST) ? '0 : bad_sum;
        end
      end else if (i_valid) begin
        // Unlocked words reload the state, so an error reseeds at once
        state_r  <= received_tail;
        seeded_r <= !zero_seed;
        if (seeded_r && !word_error) begin
          if (streak_r == STREAK_W'(LOCK_WORDS - 1)) begin
            streak_r <= '0;
            lock_r   <= 1'b1;
            window_r <= '0;
            bad_r    <= '0;
          end else begin
            streak_r <= streak_r + 1'b1;
          end
        end else begin
          streak_r <= '0;
        end
      end
    end
  end

  assign o_lock = lock_r;
  assign o_lol  = lose;

  // ===========================================================================
  // Error counts
  // ===========================================================================
  logic [N_GROUP-1:0][GROUP_W-1:0] group_nxt;
  logic [N_GROUP-1:0][GROUP_W-1:0] group_r;
  logic                            group_count_r;
  logic                            group_error_r;

  logic [ WORD_W-1:0]              word_bits;
  logic [ WORD_W-1:0]              word_bits_r;
  logic                            word_count_r;
  logic                            word_error_r;

  logic [COUNT_W-1:0]              err_bits_r;
  logic [COUNT_W-1:0]              err_words_r;
  logic [COUNT_W-1:0]              err_bits_nxt;
  logic [COUNT_W-1:0]              err_words_nxt;
  logic [  COUNT_W:0]              err_bits_sum;
  logic [  COUNT_W:0]              err_words_sum;

  always_comb begin
    for (int g = 0; g < N_GROUP; g++) begin
      group_nxt[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        group_nxt[g] = group_nxt[g] + GROUP_W'(mismatch[g*GROUP+i]);
      end
    end
  end

  always_comb begin
    word_bits = '0;
    for (int g = 0; g < N_GROUP; g++) begin
      word_bits = word_bits + WORD_W'(group_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r       <= '0;
      group_count_r <= 1'b0;
      group_error_r <= 1'b0;
      word_bits_r   <= '0;
      word_count_r  <= 1'b0;
      word_error_r  <= 1'b0;
    end else begin
      group_r       <= group_nxt;
      group_count_r <= active && lock_r;
      group_error_r <= word_error;
      word_bits_r   <= word_bits;
      word_count_r  <= group_count_r;
      word_error_r  <= group_error_r;
    end
  end

  // Saturating counters
  assign err_bits_sum  = {1'b0, err_bits_r} + (COUNT_W + 1)'(word_bits_r);
  assign err_words_sum = {1'b0, err_words_r} + (COUNT_W + 1)'(word_error_r);

  always_comb begin
    err_bits_nxt  = err_bits_r;
    err_words_nxt = err_words_r;
    if (i_clr) begin
      err_bits_nxt  = '0;
      err_words_nxt = '0;
    end else if (word_count_r) begin
      err_bits_nxt  = err_bits_sum[COUNT_W] ? '1 : err_bits_sum[COUNT_W-1:0];
      err_words_nxt = err_words_sum[COUNT_W] ? '1 : err_words_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_bits_r  <= '0;
      err_words_r <= '0;
    end else begin
      err_bits_r  <= err_bits_nxt;
      err_words_r <= err_words_nxt;
    end
  end

  assign o_err_bits  = err_bits_r;
  assign o_err_words = err_words_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_BIT % GROUP == 0 && HALF_BIT >= STATE_W)
    else $fatal(1, "word width must be a multiple of the count group and hold a seed per rate");
  end

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rate_r212 |-> o_sym_err[N_SYM-1:HALF_SYM] == '0);

  a_lol_on_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lol |-> o_lock ##1 !o_lock);

  a_lol_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lol |=> !o_lol);

  a_bad_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_r <= BAD_W'(WINDOW_LAST));

  // The counts only rise from the values they hold, and only for counted words
  a_bits_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clr |-> err_bits_nxt >= err_bits_r && (word_count_r || err_bits_nxt == err_bits_r));

  a_words_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clr |-> err_words_nxt >= err_words_r && (word_count_r || err_words_nxt == err_words_r));

  a_word_has_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_error_r == (word_bits_r != '0));

  a_unlocked_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_count_r |-> $past(lock_r));
`endif

endmodule
