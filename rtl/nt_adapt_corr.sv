// =============================================================================
// nt_adapt_corr.sv : sign-sign correlators and window sums
// =============================================================================

module nt_adapt_corr
  import nt_pkg::*;
  import nt_adapt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  rate_e                 i_rate,
    // Corrected samples
    input  sample_t  [ N_SYM-1:0] i_word,
    input  logic                  i_word_valid,
    // DFE error stage
    input  err_t     [ N_SYM-1:0] i_err,
    input  sym_t     [ N_SYM-1:0] i_err_dec,
    input  ffe_out_t [ N_SYM-1:0] i_err_y,
    input  logic                  i_err_valid,
    // Only the mode, h1, h2, a and the levels of the set are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  coef_t                 i_err_coef,
    /* verilator lint_on UNUSEDSIGNAL */
    // Control
    input  logic                  i_run,
    input  logic                  i_clear,
    input  logic     [       3:0] i_win,
    input  logic     [       7:0] i_vga_target,
    // Window sums
    output acc_t     [N_COEF-1:0] o_sums,
    output logic                  o_sums_valid
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int TAIL = NT_TAPS - 1;
  localparam int REG_W = N_SYM + TAIL;
  localparam int HALF = N_SYM / 2;
  localparam int N_DEC = N_SYM / DECIM;
  localparam int CNT_W = $clog2(N_SYM + 1);
  localparam int DCNT_W = $clog2(N_DEC + 1);
  localparam int VGA_GRP = 16;
  localparam int N_VPART = N_SYM / VGA_GRP;
  localparam int MAG_W = ADC_W + 1;
  localparam int VPART_W = MAG_W + $clog2(VGA_GRP);
  localparam int VSUM_W = MAG_W + $clog2(N_SYM) + 1;
  localparam int YLEV_W = ((Y_W > LVL_W) ? Y_W : LVL_W) + 1;
  localparam int E2_W = FB_W + 1;
  localparam int PROD_W = A_W + LVL_W + 1;
  localparam int COUNT_W = WIN_EXP_MAX;

  typedef logic signed [YLEV_W-1:0] ylev_t;

  // ===========================================================================
  // Active symbols
  // ===========================================================================
  // Symbols of the upper half are idle in R106. Every count below is masked
  // to the active symbols, and every carry into the next word is taken from
  // the last active symbol.
  logic             full_rate;
  logic [N_SYM-1:0] active;
  logic [N_DEC-1:0] active_dec;

  assign full_rate  = i_rate == RATE_R212;
  assign active     = full_rate ? '1 : {{HALF{1'b0}}, {HALF{1'b1}}};
  assign active_dec = full_rate ? '1 : {{(N_DEC / 2) {1'b0}}, {(N_DEC / 2) {1'b1}}};

  // ===========================================================================
  // Regressor sign delay
  // ===========================================================================
  // Only the sign bits travel, so the delay costs one bit per sample.
  logic [N_SYM-1:0] sign_line_r[ERR_DELAY];
  logic [ERR_DELAY-1:0] valid_line_r;
  logic [N_SYM-1:0] word_sign;
  logic [TAIL-1:0] tail_r;
  logic [N_SYM-1:0] aligned_sign;
  logic [REG_W-1:0] regress;
  logic aligned_valid;

  always_comb begin
    for (int i = 0; i < N_SYM; i++) begin
      word_sign[i] = i_word[i][ADC_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    sign_line_r[0] <= word_sign;
    for (int s = 1; s < ERR_DELAY; s++) begin
      sign_line_r[s] <= sign_line_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_line_r <= '0;
    end else begin
      valid_line_r <= {valid_line_r[ERR_DELAY-2:0], i_word_valid};
    end
  end

  assign aligned_sign  = sign_line_r[ERR_DELAY-1];
  assign aligned_valid = valid_line_r[ERR_DELAY-1];
  assign regress       = {aligned_sign, tail_r};

  // Tail of the previous valid word, zero (non-negative) until one has passed
  logic [TAIL-1:0] tail_nxt;

  assign tail_nxt = full_rate ? regress[REG_W-1-:TAIL] : regress[HALF+TAIL-1-:TAIL];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else if (aligned_valid) begin
      tail_r <= tail_nxt;
    end
  end

  // ===========================================================================
  // Stage 1: error word capture
  // ===========================================================================
  // Last two active decisions of the previous valid error word, zero from
  // reset
  sym_t seed1_r;
  sym_t seed2_r;
  sym_t last_dec;
  sym_t before_last_dec;

  assign last_dec        = full_rate ? i_err_dec[N_SYM-1] : i_err_dec[HALF-1];
  assign before_last_dec = full_rate ? i_err_dec[N_SYM-2] : i_err_dec[HALF-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed1_r <= '0;
      seed2_r <= '0;
    end else if (i_err_valid) begin
      seed1_r <= last_dec;
      seed2_r <= before_last_dec;
    end
  end

  logic                      valid1_r;
  logic      [    N_SYM-1:0] err_neg1_r;
  logic      [    REG_W-1:0] regress1_r;
  sym_t      [    N_SYM-1:0] dec1_r;
  sym_t      [    N_SYM-1:0] prev1_r;
  sym_t      [    N_SYM-1:0] before1_r;
  ffe_out_t  [    N_DEC-1:0] ydec1_r;
  det_mode_e                 mode1_r;
  fb_t                       h1_1_r;
  fb_t                       h1_triple1_r;
  fb_t                       h2_1_r;
  fb_t                       h2_triple1_r;
  target_t                   a1_r;
  level_t    [NT_LEVELS-1:0] level1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N_SYM; n++) begin
      err_neg1_r[n] <= i_err[n][ERR_W-1];
    end
    regress1_r <= regress;
    dec1_r     <= i_err_dec;
    prev1_r    <= {i_err_dec[N_SYM-2:0], seed1_r};
    before1_r  <= {i_err_dec[N_SYM-3:0], seed1_r, seed2_r};
    for (int i = 0; i < N_DEC; i++) begin
      ydec1_r[i] <= i_err_y[DECIM*i+DECIM-1];
    end
    mode1_r      <= i_err_coef.mode;
    h1_1_r       <= fb_t'(i_err_coef.h1);
    h1_triple1_r <= fb_t'(i_err_coef.h1) + (fb_t'(i_err_coef.h1) <<< 1);
    h2_1_r       <= fb_t'(i_err_coef.h2);
    h2_triple1_r <= fb_t'(i_err_coef.h2) + (fb_t'(i_err_coef.h2) <<< 1);
    a1_r         <= i_err_coef.a;
    level1_r     <= i_err_coef.level;
  end

  // ===========================================================================
  // Stage 2: popcounts and feedback of the taps not in force
  // ===========================================================================
  logic                                     valid2_r;
  logic      [    CNT_W-1:0]                tap_miss2_r    [  NT_TAPS];
  logic      [    CNT_W-1:0]                prev_miss2_r;
  logic      [    CNT_W-1:0]                before_miss2_r;
  logic      [    CNT_W-1:0]                lvl_count2_r   [NT_LEVELS];
  logic      [    CNT_W-1:0]                lvl_pos2_r     [NT_LEVELS];
  fb_t       [NT_LEVELS-1:0][NT_LEVELS-1:0] fb_other2_r;
  ylev_t     [    N_DEC-1:0]                ylev2_r;
  sym_t      [    N_DEC-1:0]                pdec2_r;
  sym_t      [    N_DEC-1:0]                bdec2_r;
  det_mode_e                                mode2_r;

  logic      [    N_SYM-1:0]                prev_neg1;
  logic      [    N_SYM-1:0]                before_neg1;
  fb_t       [NT_LEVELS-1:0]                fb_target;
  fb_t       [NT_LEVELS-1:0]                fb_first;
  fb_t       [NT_LEVELS-1:0]                fb_second;
  fb_t       [NT_LEVELS-1:0][NT_LEVELS-1:0] fb_other;

  always_comb begin
    for (int n = 0; n < N_SYM; n++) begin
      prev_neg1[n]   = !prev1_r[n][1];
      before_neg1[n] = !before1_r[n][1];
    end
  end

  // Target feedback rnd(a L(p) / 2^8) and the tap products h1 s(p), h2 s(p)
  always_comb begin
    logic signed [PROD_W-1:0] product;
    // The rounded product lies within -511 .. 509, so its high bits are sign
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PROD_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */

    for (int p = 0; p < NT_LEVELS; p++) begin
      product = $signed({1'b0, a1_r}) * PROD_W'(level1_r[p]);
      if (product < 0) begin
        rounded = (product + PROD_W'(127)) >>> A_W;
      end else begin
        rounded = (product + PROD_W'(128)) >>> A_W;
      end
      fb_target[p] = fb_t'(rounded);
    end

    fb_first[0]  = -h1_triple1_r;
    fb_first[1]  = -h1_1_r;
    fb_first[2]  = h1_1_r;
    fb_first[3]  = h1_triple1_r;
    fb_second[0] = -h2_triple1_r;
    fb_second[1] = -h2_1_r;
    fb_second[2] = h2_1_r;
    fb_second[3] = h2_triple1_r;
  end

  // In DFE mode a keeps its one-tap feedback. In MLSE mode h1 and h2 share
  // the table, whose sums stay within -3072 .. 3072 and are exact at 13 bits.
  always_comb begin
    for (int p1 = 0; p1 < NT_LEVELS; p1++) begin
      for (int p2 = 0; p2 < NT_LEVELS; p2++) begin
        if (mode1_r == MODE_DFE) begin
          fb_other[p1][p2] = fb_target[p1];
        end else begin
          fb_other[p1][p2] = fb_first[p1] + fb_second[p2];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NT_TAPS; k++) begin
      tap_miss2_r[k] <= CNT_W'($countones((err_neg1_r ^ regress1_r[TAIL-k+:N_SYM]) & active));
    end
    prev_miss2_r   <= CNT_W'($countones((err_neg1_r ^ prev_neg1) & active));
    before_miss2_r <= CNT_W'($countones((err_neg1_r ^ before_neg1) & active));
    for (int q = 0; q < NT_LEVELS; q++) begin
      logic [N_SYM-1:0] at_level;
      for (int n = 0; n < N_SYM; n++) begin
        at_level[n] = active[n] && dec1_r[n] == sym_t'(q);
      end
      lvl_count2_r[q] <= CNT_W'($countones(at_level));
      lvl_pos2_r[q]   <= CNT_W'($countones(at_level & ~err_neg1_r));
    end
    fb_other2_r <= fb_other;
    for (int i = 0; i < N_DEC; i++) begin
      ylev2_r[i] <= ylev_t'(ydec1_r[i]) - ylev_t'(level1_r[dec1_r[DECIM*i+DECIM-1]]);
      pdec2_r[i] <= prev1_r[DECIM*i+DECIM-1];
      bdec2_r[i] <= before1_r[DECIM*i+DECIM-1];
    end
    mode2_r <= mode1_r;
  end

  // ===========================================================================
  // Stage 3: error of the taps not in force and terms
  // ===========================================================================
  logic               valid3_r;
  term_t [N_COEF-1:0] term3_r;
  logic  [ N_DEC-1:0] other_miss_prev;
  logic  [ N_DEC-1:0] other_miss_before;
  term_t [N_COEF-1:0] term;

  // e2 = (y - L(d(n))) - F2(d(n-1), d(n-2)), only its sign is kept
  always_comb begin
    logic signed [E2_W-1:0] other_err;
    for (int i = 0; i < N_DEC; i++) begin
      other_err = E2_W'(ylev2_r[i]) - E2_W'(fb_other2_r[pdec2_r[i]][bdec2_r[i]]);
      other_miss_prev[i] = active_dec[i] && (other_err[E2_W-1] ^ !pdec2_r[i][1]);
      other_miss_before[i] = active_dec[i] && (other_err[E2_W-1] ^ !bdec2_r[i][1]);
    end
  end

  always_comb begin
    term_t active_prev;
    term_t active_before;
    term_t other_prev;
    term_t other_before;
    term_t count;
    term_t dec_count;
    logic [DCNT_W-1:0] prev_count;
    logic [DCNT_W-1:0] before_count;

    count     = full_rate ? term_t'(N_SYM) : term_t'(HALF);
    dec_count = full_rate ? term_t'(N_DEC) : term_t'(N_DEC / 2);

    term      = '0;
    for (int k = 0; k < NT_TAPS; k++) begin
      term[k] = (term_t'(tap_miss2_r[k]) <<< 1) - count;
    end

    prev_count    = DCNT_W'($countones(other_miss_prev));
    before_count  = DCNT_W'($countones(other_miss_before));
    active_prev   = count - (term_t'(prev_miss2_r) <<< 1);
    active_before = count - (term_t'(before_miss2_r) <<< 1);
    other_prev    = (dec_count - (term_t'(prev_count) <<< 1)) <<< DECIM_SHIFT;
    other_before  = (dec_count - (term_t'(before_count) <<< 1)) <<< DECIM_SHIFT;
    if (mode2_r == MODE_DFE) begin
      term[IDX_H1] = active_prev;
      term[IDX_H2] = active_before;
      term[IDX_A]  = other_prev;
    end else begin
      term[IDX_H1] = other_prev;
      term[IDX_H2] = other_before;
      term[IDX_A]  = active_prev;
    end

    for (int q = 0; q < NT_LEVELS; q++) begin
      term[IDX_LEVEL+q] = ((term_t'(lvl_pos2_r[q]) <<< 1) - term_t'(lvl_count2_r[q])) <<< LEVEL_SHIFT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    term3_r <= term;
  end

  // ===========================================================================
  // VGA vote
  // ===========================================================================
  // The vote is counted once per word, so its weight doubles in R212 with the
  // dead zones that it meets.
  localparam int N_ACTIVE_VPART = N_VPART / 2;

  logic                vvalid1_r;
  logic  [VPART_W-1:0] vpart1_r  [N_VPART];
  logic                vvalid2_r;
  term_t               vterm2_r;
  logic  [ VSUM_W-1:0] vsum;
  logic  [ VSUM_W-1:0] vtarget;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < N_VPART; g++) begin
      logic [VPART_W-1:0] part;
      part = '0;
      for (int i = 0; i < VGA_GRP; i++) begin
        logic signed [MAG_W-1:0] sample;
        logic signed [MAG_W-1:0] magnitude;
        sample    = MAG_W'(i_word[VGA_GRP*g+i]);
        magnitude = (sample < 0) ? -sample : sample;
        part      = part + VPART_W'(magnitude);
      end
      vpart1_r[g] <= (full_rate || g < N_ACTIVE_VPART) ? part : '0;
    end
  end

  always_comb begin
    vsum = '0;
    for (int g = 0; g < N_VPART; g++) begin
      vsum = vsum + VSUM_W'(vpart1_r[g]);
    end
    vtarget = (full_rate ? VSUM_W'(N_SYM) : VSUM_W'(HALF)) * VSUM_W'(i_vga_target);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vvalid1_r <= 1'b0;
      vvalid2_r <= 1'b0;
    end else begin
      vvalid1_r <= i_word_valid;
      vvalid2_r <= vvalid1_r;
    end
  end

  term_t vweight;

  assign vweight = full_rate ? term_t'(1 << (VGA_SHIFT + 1)) : term_t'(1 << VGA_SHIFT);

  always_ff @(posedge i_clk) begin
    if (vsum < vtarget) begin
      vterm2_r <= vweight;
    end else if (vsum > vtarget) begin
      vterm2_r <= -vweight;
    end else begin
      vterm2_r <= '0;
    end
  end

  // ===========================================================================
  // Stage 4: accumulators and window
  // ===========================================================================
  logic [SETTLE_W-1:0] settle_r;
  logic [ COUNT_W-1:0] count_r;
  logic [ COUNT_W-1:0] count_last;
  logic                take;
  logic                vtake;
  logic                window_end;
  acc_t [  N_COEF-1:0] acc_r;
  acc_t [  N_COEF-1:0] acc_sum;
  acc_t [  N_COEF-1:0] sums_r;
  logic                sums_valid_r;

  // Terms from words of an older set are dropped after every bank request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (i_clear) begin
      settle_r <= SETTLE_W'(SETTLE);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  assign take       = valid3_r && i_run && !i_clear && settle_r == '0;
  assign vtake      = vvalid2_r && i_run && !i_clear && settle_r == '0;
  assign count_last = COUNT_W'((1 << (WIN_EXP_W'(i_win) + WIN_EXP_W'(WIN_BASE))) - 1);
  assign window_end = take && count_r >= count_last;

  always_comb begin
    for (int i = 0; i < N_COEF; i++) begin
      acc_sum[i] = acc_r[i];
      if (take) begin
        acc_sum[i] = acc_sum[i] + acc_t'(term3_r[i]);
      end
    end
    if (vtake) begin
      acc_sum[IDX_VGA] = acc_sum[IDX_VGA] + acc_t'(vterm2_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_run) begin
      count_r      <= '0;
      acc_r        <= '0;
      sums_valid_r <= 1'b0;
    end else begin
      sums_valid_r <= window_end;
      if (window_end) begin
        count_r <= '0;
        acc_r   <= '0;
      end else begin
        if (take) count_r <= count_r + 1'b1;
        acc_r <= acc_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sums_r <= '0;
    end else if (window_end) begin
      sums_r <= acc_sum;
    end
  end

  assign o_sums       = sums_r;
  assign o_sums_valid = sums_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Corrected samples and error words line up
  a_err_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aligned_valid == i_err_valid);

  a_sums_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sums_valid |=> !o_sums_valid);

  a_clear_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !o_sums_valid && acc_r == '0);

  a_window_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |-> count_r >= COUNT_W'(15));

  // The settle count assumes these depths from each input to the sums
  a_corr_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid3_r |-> $past(
      i_err_valid, CORR_LATENCY
  ));

  a_vga_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vvalid2_r |-> $past(
      i_word_valid, VGA_LATENCY
  ));

  // Seed pair follows the last two decisions of the previous valid word
  a_seed_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid |=> seed1_r == $past(
      full_rate ? i_err_dec[N_SYM-1] : i_err_dec[HALF-1]
  ) && seed2_r == $past(
      full_rate ? i_err_dec[N_SYM-2] : i_err_dec[HALF-2]
  ));
`endif

endmodule
