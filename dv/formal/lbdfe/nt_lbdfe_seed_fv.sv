// =============================================================================
// nt_lbdfe_seed_fv.sv : seed loop of the select cell carries the last pair
// =============================================================================

module nt_lbdfe_seed_fv
  import nt_pkg::*;
#(
    parameter  int N_SYM  = 16,
    parameter  int SEG    = 4,
    localparam int NSEG   = N_SYM / SEG,
    localparam int STATES = NT_LEVELS * NT_LEVELS,
    localparam int PAIR_W = 2 * SYM_W
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input rate_e                                 i_rate,
    input sym_t  [NSEG-1:0][STATES-1:0][SEG-1:0] i_chain,
    input logic                                  i_valid
);

  typedef logic [PAIR_W-1:0] pair_t;

  // ===========================================================================
  // Select cell
  // ===========================================================================
  // The sub-chains are free. The overlap maps are their last two decisions,
  // as the segments of the unit deliver them.
  pair_t [ NSEG-1:0][STATES-1:0] overlap;
  sym_t  [N_SYM-1:0]             dec;
  pair_t                         word_seed;

  always_comb begin
    for (int j = 0; j < NSEG; j++) begin
      for (int state = 0; state < STATES; state++) begin
        overlap[j][state] = {i_chain[j][state][SEG-1], i_chain[j][state][SEG-2]};
      end
    end
  end

  nt_lbdfe_select #(
      .N_SYM(N_SYM),
      .SEG  (SEG)
  ) u_select (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rate   (i_rate),
      .i_chain  (i_chain),
      .i_overlap(overlap),
      .i_valid  (i_valid),
      .o_dec    (dec),
      .o_seed   (word_seed)
  );

  // ===========================================================================
  // Rate
  // ===========================================================================
  // The rate is free and changes only in reset, so both rates are proved
  localparam int HALF_SYM = N_SYM / 2;

  rate_e rate_r;
  logic  rst_n_r;

  always_ff @(posedge i_clk) begin
    rate_r  <= i_rate;
    rst_n_r <= i_rst_n;
  end

  always_comb begin
    if (i_rst_n && rst_n_r) begin
      m_rate_stable : assume (i_rate == rate_r);
    end
  end

  // Last active pair of a decision word
  function automatic pair_t last_pair(input rate_e rate, input sym_t [N_SYM-1:0] word);
    if (rate == RATE_R212) begin
      return {word[N_SYM-1], word[N_SYM-2]};
    end
    return {word[HALF_SYM-1], word[HALF_SYM-2]};
  endfunction

  // ===========================================================================
  // Last pair of the output stream
  // ===========================================================================
  // A word on i_valid leaves on o_dec two cycles later
  logic  [2:1] valid_r;
  pair_t       last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[1], i_valid};
      if (valid_r[2]) begin
        last_r <= last_pair(i_rate, dec);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // a_seed_carried and a_seg_seed are the properties: the seed of a word is
  // the last active pair of the previous valid word, and the seed of every
  // later segment is the last pair of the segment before it as the post-cell
  // picks it, in both halves and both rates. a_loop_state strengthens them for
  // the induction: the loop register holds the last active pair of the newest
  // valid word that has passed it, whether that word is in the decision stage,
  // at the output or gone.
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  always_comb begin
    if (checking_r && i_rst_n) begin
      if (valid_r[2]) begin
        a_seed_carried : assert (word_seed == last_r);
      end
      a_loop_state :
      assert (u_select.seed_r == (valid_r[1] ? last_pair(
          i_rate, u_select.dec_nxt
      ) : valid_r[2] ? last_pair(
          i_rate, dec
      ) : last_r));
    end
  end

  for (genvar j = 1; j < NSEG; j++) begin : g_seg_seed
    always_comb begin
      if (checking_r && i_rst_n) begin
        a_seg_seed :
        assert (u_select.seg_seed[j] == {u_select.dec_nxt[j*SEG-1], u_select.dec_nxt[j*SEG-2]});
      end
    end
  end

endmodule
