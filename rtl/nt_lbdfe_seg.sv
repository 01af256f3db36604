// =============================================================================
// nt_lbdfe_seg.sv : loop segment with four seeded sub-chains
// =============================================================================

module nt_lbdfe_seg
  import nt_pkg::*;
#(
    parameter int SEG = NT_SEG
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  sym_t [      SEG-1:0][NT_LEVELS-1:0] i_cand,
    output sym_t [NT_LEVELS-1:0][      SEG-1:0] o_chain,
    output sym_t [NT_LEVELS-1:0]                o_overlap
);

  sym_t [NT_LEVELS-1:0][SEG-1:0] chain_nxt;
  sym_t [NT_LEVELS-1:0][SEG-1:0] chain_r;

  // ===========================================================================
  // Sub-chains
  // ===========================================================================
  // Sub-chain s assumes that the decision before the segment is level s. Every
  // later symbol takes the candidate selected by its predecessor in the chain.
  always_comb begin
    for (int seed = 0; seed < NT_LEVELS; seed++) begin
      chain_nxt[seed][0] = i_cand[0][seed];
      for (int i = 1; i < SEG; i++) begin
        chain_nxt[seed][i] = i_cand[i][chain_nxt[seed][i-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chain_r <= chain_nxt;
  end

  // ===========================================================================
  // Overlap map
  // ===========================================================================
  always_comb begin
    for (int seed = 0; seed < NT_LEVELS; seed++) begin
      o_overlap[seed] = chain_r[seed][SEG-1];
    end
  end

  assign o_chain = chain_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Two sub-chains that meet on one decision stay together to the segment end
  for (genvar low = 0; low < NT_LEVELS; low++) begin : g_merge_low
    for (genvar high = low + 1; high < NT_LEVELS; high++) begin : g_merge_high
      for (genvar i = 0; i + 1 < SEG; i++) begin : g_merge_sym
        a_chains_merge :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          chain_r[low][i] == chain_r[high][i] |-> chain_r[low][i+1] == chain_r[high][i+1]);
      end
    end
  end
`endif

endmodule
