// =============================================================================
// nt_adapt_engine.sv : time-shared coefficient update engine
// =============================================================================

module nt_adapt_engine
  import nt_pkg::*;
  import nt_regs_pkg::*;
  import nt_adapt_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Window sums
    input  acc_t       [N_COEF-1:0] i_sums,
    input  logic                    i_sums_valid,
    input  logic                    i_clear,
    // Enables and configuration
    input  logic                    i_adapt_en,
    input  logic       [       1:0] i_stage,
    input  logic                    i_vga_en,
    input  logic                    i_cdr_en,
    input  logic                    i_hold,
    input  logic                    i_main_en,
    input  freeze_t                 i_freeze,
    input  logic       [       3:0] i_win,
    input  logic       [       7:0] i_dead_zone,
    input  logic       [       7:0] i_vga_zone,
    // Live values the masks depend on
    input  logic       [MAIN_W-1:0] i_main_pos,
    input  logic       [ VGA_W-1:0] i_vga,
    // Detector mode and pending MLSE switch
    input  logic                    i_dfe_mode,
    input  logic                    i_drain,
    input  logic                    i_h2_negative,
    // Step request to the bank
    output logic                    o_step_valid,
    output coef_mask_t              o_step_up,
    output coef_mask_t              o_step_down,
    output logic                    o_vga_settled
);

  localparam logic [1:0] STAGE_LEVELS = 2'd0;
  localparam logic [VGA_W-1:0] VGA_MAX = '1;
  localparam int VGA_GROUP = IDX_VGA / GROUP_SIZE;
  localparam int VGA_SLOT = IDX_VGA % GROUP_SIZE;
  localparam int H2_GROUP = IDX_H2 / GROUP_SIZE;
  localparam int H2_SLOT = IDX_H2 % GROUP_SIZE;
  localparam int INDEX_W = GROUP_W + 2;

  // ===========================================================================
  // Coefficients allowed to move
  // ===========================================================================
  logic [N_COEF-1:0] allowed;
  logic              loops_on;
  logic              all_stages;

  assign loops_on   = i_adapt_en && !i_hold;
  assign all_stages = i_stage != STAGE_LEVELS;

  always_comb begin
    allowed = '0;
    for (int k = 0; k < NT_TAPS; k++) begin
      logic is_main;
      logic is_first_pre;
      is_main = k == int'(i_main_pos);
      is_first_pre = i_main_pos != '0 && k == int'(i_main_pos) - 1;
      allowed[k] = loops_on && !i_freeze.tap[k] && (is_main ? i_main_en : all_stages)
          && !(is_first_pre && i_cdr_en);
    end
    allowed[IDX_H1] = loops_on && all_stages && !i_freeze.h1;
    allowed[IDX_H2] = loops_on && all_stages && !i_freeze.h2;
    allowed[IDX_A]  = loops_on && all_stages && !i_freeze.a;
    for (int q = 0; q < NT_LEVELS; q++) begin
      allowed[IDX_LEVEL+q] = loops_on && !i_freeze.levels;
    end

    // The outer level holds the gain while the main tap adapts
    allowed[IDX_LEVEL+NT_LEVELS-1] = loops_on && !i_freeze.levels && !i_main_en;

    allowed[IDX_VGA] = i_vga_en && !i_hold && !i_freeze.vga;
  end

  // ===========================================================================
  // Group visits
  // ===========================================================================
  // Group 0 is visited in the cycle the closed sums arrive, and the
  // registers carry groups 1 to 7.
  logic               visiting_r;
  logic [GROUP_W-1:0] group_r;
  logic               visiting;
  logic [GROUP_W-1:0] group;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      visiting_r <= 1'b0;
      group_r    <= '0;
    end else if (i_sums_valid) begin
      visiting_r <= 1'b1;
      group_r    <= GROUP_W'(1);
    end else if (visiting_r) begin
      visiting_r <= group_r != GROUP_W'(N_GROUPS - 1);
      group_r    <= group_r + 1'b1;
    end
  end

  assign visiting = i_sums_valid || visiting_r;
  assign group    = i_sums_valid ? '0 : group_r;

  // ===========================================================================
  // Dead zone compare, one group per cycle
  // ===========================================================================
  acc_t                  threshold;
  acc_t                  vga_threshold;
  acc_t [GROUP_SIZE-1:0] limit;
  acc_t [GROUP_SIZE-1:0] picked;
  logic [GROUP_SIZE-1:0] due_up;
  logic [GROUP_SIZE-1:0] due_down;
  logic [    N_COEF-1:0] up;
  logic [    N_COEF-1:0] down;

  assign threshold = acc_t'(i_dead_zone) <<< (WIN_EXP_W'(i_win) + WIN_EXP_W'(WIN_BASE));
  assign vga_threshold = acc_t'(i_vga_zone) <<< (WIN_EXP_W'(i_win) + WIN_EXP_W'(WIN_BASE));

  // ===========================================================================
  // DFE span
  // ===========================================================================
  // In DFE mode c(m+1) to c(m+3) are not stepped against a due DFE partner
  // that may step. The partner sums are held for the round, so they are
  // compared in the visit cycle of the FFE tap with the dead zone of that cycle.
  logic                  span_on;
  logic                  h1_up;
  logic                  h1_down;
  logic                  h2_up;
  logic                  h2_down;
  logic [   INDEX_W-1:0] first_post;
  logic [   INDEX_W-1:0] second_post;
  logic [   INDEX_W-1:0] third_post;
  logic [GROUP_SIZE-1:0] hold_up;
  logic [GROUP_SIZE-1:0] hold_down;

  assign span_on     = i_dfe_mode && !i_drain;
  assign h1_up       = allowed[IDX_H1] && i_sums[IDX_H1] > threshold;
  assign h1_down     = allowed[IDX_H1] && i_sums[IDX_H1] < -threshold;
  assign h2_up       = allowed[IDX_H2] && i_sums[IDX_H2] > threshold;
  assign h2_down     = allowed[IDX_H2] && i_sums[IDX_H2] < -threshold;
  assign first_post  = INDEX_W'(i_main_pos) + INDEX_W'(1);
  assign second_post = INDEX_W'(i_main_pos) + INDEX_W'(2);
  assign third_post  = INDEX_W'(i_main_pos) + INDEX_W'(3);

  always_comb begin
    for (int i = 0; i < GROUP_SIZE; i++) begin
      logic [INDEX_W-1:0] index;
      logic               h1_partner;
      logic               h2_partner;
      index        = {group, 2'(i)};
      h1_partner   = index == first_post || index == second_post;
      h2_partner   = index == second_post || index == third_post;
      hold_down[i] = span_on && ((h1_partner && h1_up) || (h2_partner && h2_up));
      hold_up[i]   = span_on && ((h1_partner && h1_down) || (h2_partner && h2_down));
    end
  end

  always_comb begin
    for (int i = 0; i < GROUP_SIZE; i++) begin
      picked[i]   = i_sums[{group, 2'(i)}];
      limit[i]    = (group == GROUP_W'(VGA_GROUP) && i == VGA_SLOT) ? vga_threshold : threshold;
      due_up[i]   = picked[i] > limit[i] && !hold_up[i];
      due_down[i] = picked[i] < -limit[i] && !hold_down[i];
    end

    // A pending switch steps h2 toward zero whatever its sum
    if (i_drain && group == GROUP_W'(H2_GROUP)) begin
      due_up[H2_SLOT]   = i_h2_negative;
      due_down[H2_SLOT] = !i_h2_negative;
    end
  end

  always_comb begin
    up   = '0;
    down = '0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      up[{group, 2'(i)}]   = visiting && due_up[i];
      down[{group, 2'(i)}] = visiting && due_down[i];
    end
    up   = up & allowed;
    down = down & allowed;
  end

  // ===========================================================================
  // Step register
  // ===========================================================================
  // The step is registered to keep the compare out of the bank path. A bank
  // request in the compare cycle cancels it, so no step from an older window
  // lands on a restored or committed set.
  logic       step_valid_r;
  coef_mask_t step_up_r;
  coef_mask_t step_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= !i_clear && (|up || |down);
    end
  end

  always_ff @(posedge i_clk) begin
    step_up_r   <= coef_mask_t'(up[MASK_W-1:0]);
    step_down_r <= coef_mask_t'(down[MASK_W-1:0]);
  end

  assign o_step_valid = step_valid_r;
  assign o_step_up    = step_valid_r ? step_up_r : '0;
  assign o_step_down  = step_valid_r ? step_down_r : '0;

  // ===========================================================================
  // VGA settled
  // ===========================================================================
  // Settled means no VGA step was due at the last visit, or none could be
  // taken because the code is frozen or at the end of its range.
  logic vga_settled_r;
  logic vga_visit;
  logic vga_blocked;

  assign vga_visit = visiting && group == GROUP_W'(VGA_GROUP);
  assign vga_blocked = i_freeze.vga || (due_up[VGA_SLOT] && i_vga == VGA_MAX)
      || (due_down[VGA_SLOT] && i_vga == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_vga_en || i_hold) begin
      vga_settled_r <= 1'b0;
    end else if (vga_visit) begin
      vga_settled_r <= vga_blocked || !(due_up[VGA_SLOT] || due_down[VGA_SLOT]);
    end
  end

  assign o_vga_settled = vga_settled_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic       [NT_TAPS-1:0] first_pre;
  coef_mask_t               frozen;

  always_comb begin
    first_pre = '0;
    if (i_main_pos != '0) first_pre[int'(i_main_pos)-1] = 1'b1;
    frozen.tap   = i_freeze.tap;
    frozen.h1    = i_freeze.h1;
    frozen.a     = i_freeze.a;
    frozen.level = {NT_LEVELS{i_freeze.levels}};
    frozen.vga   = i_freeze.vga;
    frozen.h2    = i_freeze.h2;
  end

  // A new window never arrives while the previous one is being visited
  a_visit_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sums_valid |-> !visiting_r);

  a_step_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_step_up & o_step_down) == '0);

  // c(m-1) stays put while the CDR loop runs
  a_first_pre_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_valid && i_cdr_en && $past(
      i_cdr_en
  ) && $stable(
      i_main_pos
  ) |-> ((o_step_up.tap | o_step_down.tap) & first_pre) == '0);

  a_frozen_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_valid && $stable(
      i_freeze
  ) |-> ((o_step_up | o_step_down) & frozen) == '0);

  a_outer_level_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_valid && $past(
      i_main_en
  ) |-> !o_step_up.level[NT_LEVELS-1] && !o_step_down.level[NT_LEVELS-1]);

  // h2 takes the stages of h1
  a_h2_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_valid && $past(
      i_stage
  ) == STAGE_LEVELS |-> !o_step_up.h2 && !o_step_down.h2);

  // FFE taps on the DFE span never step against a due partner
  logic [NT_TAPS-1:0] h1_span;
  logic [NT_TAPS-1:0] h2_span;
  logic [NT_TAPS-1:0] no_lower;
  logic [NT_TAPS-1:0] no_raise;

  always_comb begin
    h1_span = '0;
    h2_span = '0;
    h1_span[int'(i_main_pos)+1] = 1'b1;
    h1_span[int'(i_main_pos)+2] = 1'b1;
    h2_span[int'(i_main_pos)+2] = 1'b1;
    h2_span[int'(i_main_pos)+3] = 1'b1;
    no_lower = '0;
    no_raise = '0;
    if (i_dfe_mode && !i_drain) begin
      if (!i_freeze.h1 && i_sums[IDX_H1] > threshold) no_lower |= h1_span;
      if (!i_freeze.h1 && i_sums[IDX_H1] < -threshold) no_raise |= h1_span;
      if (!i_freeze.h2 && i_sums[IDX_H2] > threshold) no_lower |= h2_span;
      if (!i_freeze.h2 && i_sums[IDX_H2] < -threshold) no_raise |= h2_span;
    end
  end

  a_span_give_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> (step_down_r.tap & $past(
      no_lower
  )) == '0 && (step_up_r.tap & $past(
      no_raise
  )) == '0);

  // On the step registers, which a forced request at the outputs does not reach
  a_drain_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r && $past(
      i_drain
  ) |-> !(step_up_r.h2 && !$past(
      i_h2_negative
  )) && !(step_down_r.h2 && $past(
      i_h2_negative
  )));

  a_step_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_step_valid, o_vga_settled}
  ));
`endif

endmodule
