// =============================================================================
// nt_mon_burst.sv : symbol error burst length histogram
// =============================================================================

module nt_mon_burst
  import nt_pkg::*;
  import nt_regs_pkg::N_BURST;
  import nt_regs_pkg::DATA_W;
  import nt_regs_pkg::word_t;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  rate_e               i_rate,
    input  logic  [  N_SYM-1:0] i_sym_err,
    input  logic                i_valid,
    input  logic                i_count,
    input  logic                i_clr,
    output word_t [N_BURST-1:0] o_burst
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int MAX_RUN = N_BURST;
  localparam int TAIL = MAX_RUN;
  localparam int EXT_W = N_SYM + TAIL;
  localparam int GROUP = 16;
  localparam int N_GROUP = N_SYM / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);
  localparam int TOTAL_W = $clog2(N_SYM + 1);
  localparam int COUNT_W = DATA_W;
  localparam int HALF_SYM = N_SYM / 2;

  logic rate_r212;

  assign rate_r212 = (i_rate == RATE_R212);

  // ===========================================================================
  // Stage 0: masked symbol errors
  // ===========================================================================
  // A valid word that the checker does not count enters as a clean word, so
  // it closes the run left open by the last counted word.
  logic [N_SYM-1:0] err0_r;
  logic             valid0_r;
  logic [ TAIL-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err0_r   <= '0;
      valid0_r <= 1'b0;
    end else begin
      err0_r   <= (i_valid && i_count) ? i_sym_err : '0;
      valid0_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else if (valid0_r) begin
      tail_r <= rate_r212 ? err0_r[N_SYM-1-:TAIL] : err0_r[HALF_SYM-1-:TAIL];
    end
  end

  // ===========================================================================
  // Stage 1: burst ends by length, counted in groups
  // ===========================================================================
  // End position p sits at extended index p + TAIL - 1, so p = 0 is the last
  // active symbol of the previous word and the last active symbol of this word
  // stays open. In R106 the positions from N_SYM/2 up would close that run on
  // an inactive symbol, so they are masked.
  logic [  EXT_W-1:0]                           ext;
  logic [  N_SYM-1:0][N_BURST-1:0]              hit;
  logic [N_BURST-1:0][N_GROUP-1:0][GROUP_W-1:0] group_nxt;
  logic [N_BURST-1:0][N_GROUP-1:0][GROUP_W-1:0] group1_r;
  logic                                         valid1_r;

  assign ext = {err0_r, tail_r};

  always_comb begin
    for (int p = 0; p < N_SYM; p++) begin
      logic run_ones;
      logic run_end;
      run_end  = ext[p+TAIL-1] && !ext[p+TAIL];
      run_ones = ext[p+TAIL-1];
      for (int l = 0; l < N_BURST - 1; l++) begin
        hit[p][l] = run_end && run_ones && !ext[p+TAIL-2-l];
        run_ones  = run_ones && ext[p+TAIL-2-l];
      end
      hit[p][N_BURST-1] = run_end && run_ones;
      if (p >= HALF_SYM && !rate_r212) begin
        hit[p] = '0;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < N_BURST; l++) begin
      for (int g = 0; g < N_GROUP; g++) begin
        group_nxt[l][g] = '0;
        for (int i = 0; i < GROUP; i++) begin
          group_nxt[l][g] = group_nxt[l][g] + GROUP_W'(hit[g*GROUP+i][l]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group1_r <= '0;
      valid1_r <= 1'b0;
    end else begin
      group1_r <= valid0_r ? group_nxt : '0;
      valid1_r <= valid0_r;
    end
  end

  // ===========================================================================
  // Stage 2: word counts
  // ===========================================================================
  logic [N_BURST-1:0][TOTAL_W-1:0] word_nxt;
  logic [N_BURST-1:0][TOTAL_W-1:0] word2_r;
  logic                            valid2_r;

  always_comb begin
    for (int l = 0; l < N_BURST; l++) begin
      word_nxt[l] = '0;
      for (int g = 0; g < N_GROUP; g++) begin
        word_nxt[l] = word_nxt[l] + TOTAL_W'(group1_r[l][g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word2_r  <= '0;
      valid2_r <= 1'b0;
    end else begin
      word2_r  <= word_nxt;
      valid2_r <= valid1_r;
    end
  end

  // ===========================================================================
  // Stage 3: saturating counters
  // ===========================================================================
  logic [N_BURST-1:0][COUNT_W-1:0] count_r;
  logic [N_BURST-1:0][COUNT_W-1:0] count_nxt;
  logic [N_BURST-1:0][  COUNT_W:0] count_sum;

  always_comb begin
    for (int l = 0; l < N_BURST; l++) begin
      count_sum[l] = {1'b0, count_r[l]} + (COUNT_W + 1)'(word2_r[l]);
      count_nxt[l] = count_r[l];
      if (i_clr) begin
        count_nxt[l] = '0;
      end else if (valid2_r) begin
        count_nxt[l] = count_sum[l][COUNT_W] ? '1 : count_sum[l][COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_burst = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (N_SYM % GROUP == 0 && HALF_SYM >= TAIL)
    else $fatal(1, "word must be a multiple of %0d symbols with a tail per rate", GROUP);
  end

  // One length per burst end
  for (genvar p = 0; p < N_SYM; p++) begin : g_hit_assert
    a_hit_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit[p]));
  end

  // A burst needs a clean symbol after it, so a word holds few of them
  a_word_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid2_r |-> word2_r[0] <= (rate_r212 ? TOTAL_W'(N_SYM / 2 + 1) : TOTAL_W'(HALF_SYM / 2 + 1)));

  a_stale_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid1_r |-> word_nxt == '0);

  a_uncounted_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_count) |=> err0_r == '0);

  // Each count only rises from the value it holds
  for (genvar l = 0; l < N_BURST; l++) begin : g_count_assert
    a_count_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clr |-> count_nxt[l] >= count_r[l] && (valid2_r || count_nxt[l] == count_r[l]));
  end

  a_burst_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_burst));
`endif

endmodule
