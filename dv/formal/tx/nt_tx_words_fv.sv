// =============================================================================
// nt_tx_words_fv.sv : host words through the transmit path
// =============================================================================

module nt_tx_words_fv
  import nt_pkg::*;
#(
    parameter int N_SYM = 4
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input rate_e                i_rate,
    input logic   [2*N_SYM-1:0] i_tx_data,
    input logic                 i_tx_valid,
    input logic                 i_precode,
    input txtap_t               i_fir_pre,
    input txtap_t               i_fir_main,
    input txtap_t               i_fir_post1,
    input txtap_t               i_fir_post2,
    input logic                 i_clr_cnt
);

  localparam int WORD_W = 2 * N_SYM;
  localparam int HALF_SYM = N_SYM / 2;
  localparam int SUM_W = 12;
  localparam int CODE_MAX = 2 ** (DAC_W - 1) - 1;
  localparam int CODE_MIN = -(2 ** (DAC_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;

  logic                 tx_ready;
  dac_t   [N_SYM-1:0]   dac_word;

  nt_tx #(
      .N_SYM(N_SYM)
  ) u_tx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rate        (i_rate),
      .i_tx_data     (i_tx_data),
      .i_tx_valid    (i_tx_valid),
      .o_tx_ready    (tx_ready),
      .i_src         (TXSRC_HOST),
      .i_precode     (i_precode),
      .i_fir_pre     (i_fir_pre),
      .i_fir_main    (i_fir_main),
      .i_fir_post1   (i_fir_post1),
      .i_fir_post2   (i_fir_post2),
      .i_clr_cnt     (i_clr_cnt),
      .o_dac_word    (dac_word),
      .o_underrun    (),
      .o_underrun_cnt()
  );

  // ===========================================================================
  // Configuration held between resets
  // ===========================================================================
  // The proof covers the word stream, so the rate, the precoder enable and
  // the taps change only in reset. The source is the host.
  rate_e  rate_r;
  logic   precode_r;
  txtap_t pre_r;
  txtap_t main_r;
  txtap_t post1_r;
  txtap_t post2_r;

  always_ff @(posedge i_clk) begin
    rate_r    <= i_rate;
    precode_r <= i_precode;
    pre_r     <= i_fir_pre;
    main_r    <= i_fir_main;
    post1_r   <= i_fir_post1;
    post2_r   <= i_fir_post2;
  end

  m_rate :
  assume property (@(posedge i_clk) !i_rst_n || i_rate == rate_r);

  m_precode :
  assume property (@(posedge i_clk) !i_rst_n || i_precode == precode_r);

  m_pre :
  assume property (@(posedge i_clk) !i_rst_n || i_fir_pre == pre_r);

  m_main :
  assume property (@(posedge i_clk) !i_rst_n || i_fir_main == main_r);

  m_post1 :
  assume property (@(posedge i_clk) !i_rst_n || i_fir_post1 == post1_r);

  m_post2 :
  assume property (@(posedge i_clk) !i_rst_n || i_fir_post2 == post2_r);

  // ===========================================================================
  // Reference transmit path
  // ===========================================================================
  // A word taken in cycle t is Gray mapped and precoded one symbol at a time
  // and leaves on the DAC in cycle t + 3. A cycle with ready high and no word
  // offered sends zero bits. Only the A active symbols are mapped, and the
  // codes from A up are zero.
  logic                    rate_r212;
  int                      active;
  logic                    taken;
  logic [WORD_W-1:0]       word;
  logic [WORD_W-1:0]       word_r;
  logic                    word_valid_r;
  sym_t [N_SYM-1:0]        ref_sym;
  sym_t [N_SYM-1:0]        ref_sym_r;
  logic                    sym_valid_r;
  sym_t                    ref_carry_r;
  sym_t [1:0]              ref_history_r;
  dac_t [N_SYM-1:0]        ref_dac_r;

  assign taken     = i_tx_valid && tx_ready;
  assign word      = taken ? i_tx_data : '0;
  assign rate_r212 = (i_rate == RATE_R212);
  assign active    = rate_r212 ? N_SYM : HALF_SYM;

  always_comb begin
    sym_t previous;
    sym_t gray;
    previous = ref_carry_r;
    for (int n = 0; n < N_SYM; n++) begin
      case ({word_r[2*n+1], word_r[2*n]})
        2'b00:   gray = 2'd0;
        2'b01:   gray = 2'd1;
        2'b11:   gray = 2'd2;
        default: gray = 2'd3;
      endcase
      if (n < active) begin
        ref_sym[n] = precode_r ? sym_t'(gray - previous) : gray;
        previous   = ref_sym[n];
      end else begin
        ref_sym[n] = '0;
      end
    end
  end

  // Tap times the nominal symbol 2 p - 3, as a sum to keep the solver on
  // adders
  function automatic sum_t scaled(input txtap_t tap, input sym_t level);
    sum_t once;
    once = sum_t'(tap);
    case (level)
      2'd0:    return -(once + once + once);
      2'd1:    return -once;
      2'd2:    return once;
      default: return once + once + once;
    endcase
  endfunction

  function automatic dac_t fir(input sym_t later, input sym_t now, input sym_t prior,
                               input sym_t earlier);
    sum_t sum;
    sum = scaled(pre_r, later) + scaled(main_r, now) + scaled(post1_r, prior)
        + scaled(post2_r, earlier);
    if (sum > sum_t'(CODE_MAX)) return dac_t'(CODE_MAX);
    if (sum < sum_t'(CODE_MIN)) return dac_t'(CODE_MIN);
    return dac_t'(sum);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r  <= 1'b0;
      sym_valid_r   <= 1'b0;
      ref_carry_r   <= '0;
      ref_history_r <= '0;
      ref_dac_r     <= '0;
    end else begin
      word_valid_r <= tx_ready;
      sym_valid_r  <= word_valid_r;
      if (word_valid_r) ref_carry_r <= rate_r212 ? ref_sym[N_SYM-1] : ref_sym[HALF_SYM-1];
      if (sym_valid_r) begin
        ref_history_r <= rate_r212 ? ref_sym_r[N_SYM-1-:2] : ref_sym_r[HALF_SYM-1-:2];
        for (int n = 0; n < N_SYM; n++) begin
          if (n < active) begin
            ref_dac_r[n] <= fir(n == active - 1 ? ref_sym[0] : ref_sym_r[n+1], ref_sym_r[n],
                                n == 0 ? ref_history_r[1] : ref_sym_r[n-1],
                                n == 0 ? ref_history_r[0] : (n == 1 ? ref_history_r[1] : ref_sym_r[n-2]));
          end else begin
            ref_dac_r[n] <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    word_r    <= word;
    ref_sym_r <= ref_sym;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every DAC word equals the reference path of the taken words, so each
  // word leaves exactly once and in order. The carry and history equalities
  // are the loop invariants that let induction close.
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  a_no_take_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !tx_ready);

  a_dac_word :
  assert property (@(posedge i_clk) !checking_r || dac_word == ref_dac_r);

  a_carry :
  assert property (@(posedge i_clk) !checking_r || u_tx.carry_r == ref_carry_r);

  a_history :
  assert property (@(posedge i_clk) !checking_r || u_tx.u_fir.history_r == ref_history_r);

endmodule
