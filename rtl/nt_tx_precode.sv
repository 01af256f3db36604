// =============================================================================
// nt_tx_precode.sv : 1/(1+D) mod-4 precoder prefix
// =============================================================================

module nt_tx_precode
  import nt_pkg::*;
#(
    parameter int N_SYM = NT_SYMS
) (
    input  sym_t [N_SYM-1:0] i_gray,
    input  sym_t             i_carry,
    input  logic             i_enable,
    output sym_t [N_SYM-1:0] o_sym
);

  // ===========================================================================
  // Alternating prefix sum
  // ===========================================================================
  // With q(n) = (-1)^n p(n), the recurrence p(n) = g(n) - p(n-1) becomes the
  // plain running sum q(n) = q(n-1) + (-1)^n g(n). The sum is formed by a
  // Sklansky prefix tree of mod-4 adders, so the depth is log2(N_SYM) adds.
  localparam int LEVELS = $clog2(N_SYM);

  sym_t [N_SYM-1:0] level_sum[LEVELS+1];
  sym_t [N_SYM-1:0] precoded;

  always_comb begin
    for (int n = 0; n < N_SYM; n++) begin
      level_sum[0][n] = n[0] ? sym_t'(0) - i_gray[n] : i_gray[n];
    end

    for (int l = 0; l < LEVELS; l++) begin
      for (int n = 0; n < N_SYM; n++) begin
        if (n[l]) begin
          level_sum[l+1][n] = level_sum[l][n] + level_sum[l][(n&~((1<<l)-1))-1];
        end else begin
          level_sum[l+1][n] = level_sum[l][n];
        end
      end
    end

    // Carry and sign
    for (int n = 0; n < N_SYM; n++) begin
      if (n[0]) begin
        precoded[n] = i_carry - level_sum[LEVELS][n];
      end else begin
        precoded[n] = level_sum[LEVELS][n] - i_carry;
      end
    end
  end

  assign o_sym = i_enable ? precoded : i_gray;

endmodule
