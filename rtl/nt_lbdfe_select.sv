// =============================================================================
// nt_lbdfe_select.sv : seed loop and loop-break select cell
// =============================================================================

module nt_lbdfe_select
  import nt_pkg::*;
#(
    parameter  int N_SYM  = NT_SYMS,
    parameter  int SEG    = NT_SEG,
    localparam int NSEG   = N_SYM / SEG,
    localparam int STATES = NT_LEVELS * NT_LEVELS,
    localparam int PAIR_W = 2 * SYM_W
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  rate_e                                      i_rate,
    input  sym_t  [  NSEG-1:0][STATES-1:0][   SEG-1:0] i_chain,
    input  logic  [  NSEG-1:0][STATES-1:0][PAIR_W-1:0] i_overlap,
    input  logic                                       i_valid,
    output sym_t  [ N_SYM-1:0]                         o_dec,
    output logic  [PAIR_W-1:0]                         o_seed
);

  // ===========================================================================
  // Sizes and local types
  // ===========================================================================
  // A state is the pair {d(n-1), d(n-2)}. The pre-cell splits the segments
  // into GROUPS groups of GROUP, at most MAX_GROUP. The seed stage walks the
  // word seed through group 0 and composes the maps inside every later group.
  // The decision stage then carries the seed from group to group, one mux per
  // group.
  localparam int MAX_GROUP = 7;
  localparam int GROUP = (NSEG / 3 > MAX_GROUP) ? MAX_GROUP : (NSEG >= 6) ? NSEG / 3 : 1;
  localparam int GROUPS = (NSEG + GROUP - 1) / GROUP;
  localparam int HALF_SEG = NSEG / 2;
  localparam int HALF_SYM = N_SYM / 2;
  localparam int TREE_DEPTH = $clog2(HALF_SEG);

  typedef logic [PAIR_W-1:0] pair_t;
  typedef pair_t [STATES-1:0] seed_map_t;

  // Map of the segment pair: the first map applied, then the second
  function automatic seed_map_t compose(input seed_map_t first, input seed_map_t second);
    seed_map_t both;
    for (int state = 0; state < STATES; state++) begin
      both[state] = second[first[state]];
    end
    return both;
  endfunction

  // Nodes of one level of a half tree, and the index of its first node
  function automatic int tree_width(input int level);
    return (HALF_SEG + (1 << level) - 1) >> level;
  endfunction

  function automatic int tree_base(input int level);
    int base;
    base = 0;
    for (int below = 0; below < level; below++) begin
      base += tree_width(below);
    end
    return base;
  endfunction

  // First segment and length of a group
  function automatic int group_first(input int group);
    return group * GROUP;
  endfunction

  function automatic int group_size(input int group);
    return (NSEG - group * GROUP < GROUP) ? NSEG - group * GROUP : GROUP;
  endfunction

  localparam int TREE_NODES = tree_base(TREE_DEPTH + 1);

  // Seed loop
  seed_map_t [      1:0][TREE_NODES-1:0]          tree;
  seed_map_t                                      lower_map;
  seed_map_t                                      upper_map;
  seed_map_t                                      full_map;
  seed_map_t                                      word_map;
  pair_t                                          seed_r;
  pair_t                                          seed_nxt;

  // Pre-cell and post-cell
  pair_t     [  GROUP:0]                          head_seed;
  pair_t     [  GROUP:0]                          head_seed_r;
  seed_map_t [ NSEG-1:0]                          prefix_map;
  seed_map_t [ NSEG-1:0]                          prefix_map_r;
  pair_t     [ GROUPS:0]                          group_seed;
  pair_t     [ NSEG-1:0]                          seg_seed;
  sym_t      [N_SYM-1:0]                          dec_nxt;
  sym_t      [N_SYM-1:0]                          dec_r;
  pair_t                                          word_seed_r;

  // Sub-chains held for the decision stage
  sym_t      [ NSEG-1:0][    STATES-1:0][SEG-1:0] chain_r;

  // ===========================================================================
  // Look-ahead tree
  // ===========================================================================
  // One tree per half of the word. Leaves are the overlap maps of the half in
  // segment order. Each level composes neighbouring pairs and passes an odd
  // node through, so the top of a tree maps the seed before the half to the
  // last two decisions of the half.
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int j = 0; j < HALF_SEG; j++) begin
        tree[half][j] = i_overlap[half*HALF_SEG+j];
      end
      for (int level = 1; level <= TREE_DEPTH; level++) begin
        for (int j = 0; j < tree_width(level); j++) begin
          if (2 * j + 1 < tree_width(level - 1)) begin
            tree[half][tree_base(level)+j] =
                compose(tree[half][tree_base(level-1)+2*j], tree[half][tree_base(level-1)+2*j+1]);
          end else begin
            tree[half][tree_base(level)+j] = tree[half][tree_base(level-1)+2*j];
          end
        end
      end
    end
  end

  assign lower_map = tree[0][TREE_NODES-1];
  assign upper_map = tree[1][TREE_NODES-1];

  // Root and rate mux
  assign full_map  = compose(lower_map, upper_map);
  assign word_map  = (i_rate == RATE_R212) ? full_map : lower_map;

  // ===========================================================================
  // Seed loop
  // ===========================================================================
  // The rate mux stays outside the loop, because i_rate changes only in
  // reset. In R106 the word map ends at the last symbol of the lower half.
  assign seed_nxt  = i_valid ? word_map[seed_r] : seed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_r <= '0;
    end else begin
      seed_r <= seed_nxt;
    end
  end

  // ===========================================================================
  // Pre-cell, seed stage
  // ===========================================================================
  // Mux chain through group 0
  always_comb begin
    pair_t seed;
    seed         = seed_r;
    head_seed[0] = seed;
    for (int j = 0; j < GROUP; j++) begin
      seed           = i_overlap[j][seed];
      head_seed[j+1] = seed;
    end
  end

  // Map chains inside the later groups. prefix_map[j] maps the seed of the
  // first segment of the group of j to the seed of segment j + 1.
  always_comb begin
    seed_map_t map;
    prefix_map = '0;
    for (int group = 1; group < GROUPS; group++) begin
      map = i_overlap[group_first(group)];
      prefix_map[group_first(group)] = map;
      for (int t = 1; t < group_size(group); t++) begin
        map = compose(map, i_overlap[group_first(group)+t]);
        prefix_map[group_first(group)+t] = map;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_seed_r  <= head_seed;
    prefix_map_r <= prefix_map;
    chain_r      <= i_chain;
  end

  // ===========================================================================
  // Pre-cell, decision stage
  // ===========================================================================
  // Group seeds, one mux per group
  always_comb begin
    pair_t seed;
    seed          = head_seed_r[GROUP];
    group_seed[0] = head_seed_r[0];
    group_seed[1] = seed;
    for (int group = 1; group < GROUPS; group++) begin
      seed                = prefix_map_r[group_first(group)+group_size(group)-1][seed];
      group_seed[group+1] = seed;
    end
  end

  // Segment seeds
  always_comb begin
    seg_seed[GROUP-1:0] = head_seed_r[GROUP-1:0];
    for (int group = 1; group < GROUPS; group++) begin
      seg_seed[group_first(group)] = group_seed[group];
      for (int t = 1; t < group_size(group); t++) begin
        seg_seed[group_first(group)+t] = prefix_map_r[group_first(group)+t-1][group_seed[group]];
      end
    end
  end

  // ===========================================================================
  // Post-cell
  // ===========================================================================
  always_comb begin
    for (int j = 0; j < NSEG; j++) begin
      for (int i = 0; i < SEG; i++) begin
        dec_nxt[j*SEG+i] = chain_r[j][seg_seed[j]][i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r       <= dec_nxt;
    word_seed_r <= head_seed_r[0];
  end

  assign o_dec  = dec_r;
  assign o_seed = word_seed_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_seed_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> seed_r == '0);

  a_seed_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |=> $stable(seed_r));

  // The loop register and the pre-cell agree on the last active pair
  pair_t last_active;

  assign last_active = (i_rate == RATE_R212) ? {dec_nxt[N_SYM-1], dec_nxt[N_SYM-2]}
      : {dec_nxt[HALF_SYM-1], dec_nxt[HALF_SYM-2]};

  a_word_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> seed_r == last_active);

  for (genvar j = 1; j < NSEG; j++) begin : g_seam
    a_seed_is_last_dec :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_seed[j] == {dec_nxt[j*SEG-1], dec_nxt[j*SEG-2]});
  end

  a_group_seed_is_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    group_seed[GROUPS] == {dec_nxt[N_SYM-1], dec_nxt[N_SYM-2]});
`endif

endmodule
