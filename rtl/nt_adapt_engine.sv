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
    input  rate_e                   i_rate,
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
    input  logic                    i_span_on,
    input  logic                    i_link_up,
    input  tap_t                    i_transfer_tap,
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
  // The sums of a round are held until the next close, so the partner and
  // transfer sums are read straight from them beside the visited group.
  acc_t                  threshold;
  acc_t                  double_threshold;
  acc_t                  quad_threshold;
  acc_t                  vga_threshold;
  acc_t [GROUP_SIZE-1:0] limit;
  acc_t [GROUP_SIZE-1:0] picked;
  logic [GROUP_SIZE-1:0] due_up;
  logic [GROUP_SIZE-1:0] due_down;
  logic [GROUP_SIZE-1:0] beyond;
  logic [    N_COEF-1:0] own_up;
  logic [    N_COEF-1:0] own_down;
  logic [    N_COEF-1:0] beyond_quad;
  logic                  drain_waits;
  logic                  drain_waited_r;

  // Every dead zone is doubled in R212, where each sum counts twice the
  // symbols and the VGA vote weighs twice as much. 4D of the longest window
  // and the widest dead zone in R212 still fits acc_t.
  logic [ WIN_EXP_W-1:0] zone_shift;

  assign zone_shift = WIN_EXP_W'(i_win) + WIN_EXP_W'(WIN_BASE) + WIN_EXP_W'(i_rate == RATE_R212);
  assign threshold = acc_t'(i_dead_zone) <<< zone_shift;
  assign double_threshold = threshold <<< 1;
  assign quad_threshold = threshold <<< 2;
  assign vga_threshold = acc_t'(i_vga_zone) <<< zone_shift;

  always_comb begin
    for (int i = 0; i < GROUP_SIZE; i++) begin
      picked[i]   = i_sums[{group, 2'(i)}];
      limit[i]    = (group == GROUP_W'(VGA_GROUP) && i == VGA_SLOT) ? vga_threshold : threshold;
      due_up[i]   = picked[i] > limit[i];
      due_down[i] = picked[i] < -limit[i];
      beyond[i]   = picked[i] > quad_threshold || picked[i] < -quad_threshold;
    end

    // A pending switch steps h2 toward zero whatever its sum, once T has
    // taken up the last step
    if (i_drain && group == GROUP_W'(H2_GROUP)) begin
      due_up[H2_SLOT]   = i_h2_negative && !drain_waits;
      due_down[H2_SLOT] = !i_h2_negative && !drain_waits;
    end
  end

  always_comb begin
    own_up      = '0;
    own_down    = '0;
    beyond_quad = '0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      own_up[{group, 2'(i)}]      = visiting && due_up[i];
      own_down[{group, 2'(i)}]    = visiting && due_down[i];
      beyond_quad[{group, 2'(i)}] = beyond[i];
    end
  end

  // ===========================================================================
  // DFE span
  // ===========================================================================
  // The parts act in turn on the request of the visit: the transfer drives
  // T = c(m+3) toward zero, the pair keeps c(m+2) and T from stepping with h1
  // and h2, and the reversal holds a coefficient's last direction while the
  // link is up.
  logic               span_track;
  logic               span_acquire;
  logic [INDEX_W-1:0] second_post;
  logic [INDEX_W-1:0] third_post;
  logic [ N_COEF-1:0] span_mask;
  logic [ N_COEF-1:0] transfer_mask;
  logic [ N_COEF-1:0] recordable;
  logic               h1_due_up;
  logic               h1_due_down;
  logic               h2_due_up;
  logic               h2_due_down;
  logic [ N_COEF-1:0] pair_no_lower;
  logic [ N_COEF-1:0] pair_no_raise;

  assign span_track   = i_span_on && i_link_up;
  assign span_acquire = i_span_on && allowed[IDX_H2];
  assign second_post  = INDEX_W'(i_main_pos) + INDEX_W'(2);
  assign third_post   = INDEX_W'(i_main_pos) + INDEX_W'(3);
  assign h1_due_up    = allowed[IDX_H1] && i_sums[IDX_H1] > threshold;
  assign h1_due_down  = allowed[IDX_H1] && i_sums[IDX_H1] < -threshold;
  assign h2_due_up    = allowed[IDX_H2] && i_sums[IDX_H2] > threshold;
  assign h2_due_down  = allowed[IDX_H2] && i_sums[IDX_H2] < -threshold;

  always_comb begin
    span_mask                  = '0;
    transfer_mask              = '0;
    span_mask[second_post]     = 1'b1;
    span_mask[third_post]      = 1'b1;
    transfer_mask[third_post]  = 1'b1;
    recordable                 = ~transfer_mask;
    recordable[IDX_VGA]        = 1'b0;
    pair_no_lower              = '0;
    pair_no_raise              = '0;
    pair_no_lower[second_post] = h1_due_up;
    pair_no_raise[second_post] = h1_due_down;
    pair_no_lower[third_post]  = h2_due_up;
    pair_no_raise[third_post]  = h2_due_down;
  end

  // Transfer, while h2 may step
  acc_t transfer_sum;
  logic transfer_visit;
  logic transfer_zero;
  logic transfer_negative;
  logic transfer_toward;
  logic transfer_outward;
  logic transfer_raise;
  logic transfer_lower;
  logic [N_COEF-1:0] transfer_up;
  logic [N_COEF-1:0] transfer_down;

  assign transfer_sum = i_sums[third_post];
  assign drain_waits = allowed[third_post] && !drain_waited_r
      && (transfer_sum > threshold || transfer_sum < -threshold);

  // Wait flag of the drain, so h2 never waits on two windows in a row
  logic drain_visit;

  assign drain_visit = i_drain && visiting && group == GROUP_W'(H2_GROUP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_drain) begin
      drain_waited_r <= 1'b0;
    end else if (drain_visit) begin
      drain_waited_r <= drain_waits;
    end
  end
  assign transfer_zero = i_transfer_tap == '0;
  assign transfer_negative = i_transfer_tap[TAP_W-1];
  assign transfer_visit = span_acquire && visiting && group == third_post[INDEX_W-1:2];

  // T at zero leaves only on the outer bound, so it never toggles around zero
  always_comb begin
    transfer_raise = transfer_sum > quad_threshold;
    transfer_lower = transfer_sum < -quad_threshold;
    if (transfer_zero) begin
      transfer_toward  = 1'b0;
      transfer_outward = transfer_visit && (transfer_raise || transfer_lower);
    end else if (transfer_negative) begin
      transfer_toward  = transfer_visit && !(transfer_sum < -double_threshold);
      transfer_outward = transfer_visit && transfer_lower;
    end else begin
      transfer_toward  = transfer_visit && !(transfer_sum > double_threshold);
      transfer_outward = transfer_visit && transfer_raise;
    end
  end

  always_comb begin
    transfer_up   = own_up;
    transfer_down = own_down;
    if (transfer_visit) begin
      if (transfer_zero) begin
        transfer_up[third_post]   = transfer_raise;
        transfer_down[third_post] = transfer_lower;
      end else begin
        transfer_up[third_post]   = transfer_negative ? transfer_toward : transfer_outward;
        transfer_down[third_post] = transfer_negative ? transfer_outward : transfer_toward;
      end
    end
  end

  // Pair, link up
  logic [N_COEF-1:0] pair_held;
  logic [N_COEF-1:0] pair_up;
  logic [N_COEF-1:0] pair_down;

  assign pair_held = {N_COEF{span_track}} & span_mask
      & ((transfer_down & pair_no_lower) | (transfer_up & pair_no_raise));
  assign pair_up = transfer_up & ~pair_held;
  assign pair_down = transfer_down & ~pair_held;

  // Reversal, link up
  logic [N_COEF-1:0] recorded_r;
  logic [N_COEF-1:0] recorded_nxt;
  logic [N_COEF-1:0] recorded_down_r;
  logic [N_COEF-1:0] recorded_down_nxt;
  logic [N_COEF-1:0] reversal_held;
  logic [N_COEF-1:0] up;
  logic [N_COEF-1:0] down;

  assign reversal_held = {N_COEF{span_track}} & recorded_r & ~beyond_quad
      & ((recorded_down_r & pair_up) | (~recorded_down_r & pair_down));

  assign up = pair_up & ~reversal_held & allowed;
  assign down = pair_down & ~reversal_held & allowed;

  // Recorded directions
  always_comb begin
    recorded_nxt      = recorded_r;
    recorded_down_nxt = recorded_down_r;
    for (int k = 0; k < N_COEF; k++) begin
      if (recordable[k] && (up[k] || down[k])) begin
        recorded_nxt[k]      = 1'b1;
        recorded_down_nxt[k] = down[k];
      end
    end
    if (i_clear || !span_track) begin
      recorded_nxt      = '0;
      recorded_down_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recorded_r      <= '0;
      recorded_down_r <= '0;
    end else begin
      recorded_r      <= recorded_nxt;
      recorded_down_r <= recorded_down_nxt;
    end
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

  // The step registers hold the engine's own request. The outputs can also
  // carry a request forced at the test access nets.
  a_step_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_valid_r |-> (step_up_r & step_down_r) == '0);

  // c(m-1) stays put while the CDR loop runs
  a_first_pre_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r && i_cdr_en && $past(
      i_cdr_en
  ) && $stable(
      i_main_pos
  ) |-> ((step_up_r.tap | step_down_r.tap) & first_pre) == '0);

  a_frozen_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r && $stable(
      i_freeze
  ) |-> ((step_up_r | step_down_r) & frozen) == '0);

  a_outer_level_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r && $past(
      i_main_en
  ) |-> !step_up_r.level[NT_LEVELS-1] && !step_down_r.level[NT_LEVELS-1]);

  // h2 takes the stages of h1
  a_h2_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r && $past(
      i_stage
  ) == STAGE_LEVELS |-> !step_up_r.h2 && !step_down_r.h2);

  // DFE span rule, from the sums of the visit cycle
  acc_t              bound;
  logic [N_COEF-1:0] span_barred_up;
  logic [N_COEF-1:0] span_barred_down;
  logic [N_COEF-1:0] transfer_barred_up;
  logic [N_COEF-1:0] transfer_barred_down;
  logic [N_COEF-1:0] reversal_barred_up;
  logic [N_COEF-1:0] reversal_barred_down;

  always_comb begin
    logic [INDEX_W-1:0] span_first;
    logic [INDEX_W-1:0] span_second;
    logic               h1_free;
    logic               h2_free;
    bound = acc_t'(i_dead_zone) <<< (int'(i_win) + WIN_BASE + int'(i_rate == RATE_R212));
    span_first = INDEX_W'(i_main_pos) + INDEX_W'(2);
    span_second = INDEX_W'(i_main_pos) + INDEX_W'(3);
    h1_free = loops_on && all_stages && !i_freeze.h1;
    h2_free = loops_on && all_stages && !i_freeze.h2;
    span_barred_up = '0;
    span_barred_down = '0;
    transfer_barred_up = '0;
    transfer_barred_down = '0;
    reversal_barred_up = '0;
    reversal_barred_down = '0;
    if (i_span_on && i_link_up) begin
      span_barred_down[span_first]  = h1_free && i_sums[IDX_H1] > bound;
      span_barred_up[span_first]    = h1_free && i_sums[IDX_H1] < -bound;
      span_barred_down[span_second] = h2_free && i_sums[IDX_H2] > bound;
      span_barred_up[span_second]   = h2_free && i_sums[IDX_H2] < -bound;
      for (int k = 0; k < N_COEF; k++) begin
        if (recorded_r[k] && i_sums[k] <= 4 * bound && i_sums[k] >= -4 * bound) begin
          reversal_barred_up[k]   = recorded_down_r[k];
          reversal_barred_down[k] = !recorded_down_r[k];
        end
      end
    end
    if (i_span_on && h2_free && i_transfer_tap >= 0 && !(i_sums[span_second] > 4 * bound)) begin
      transfer_barred_up[span_second] = 1'b1;
    end
    if (i_span_on && h2_free && i_transfer_tap <= 0 && !(i_sums[span_second] < -4 * bound)) begin
      transfer_barred_down[span_second] = 1'b1;
    end
  end

  a_span_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> (step_up_r & $past(
      span_barred_up
  )) == '0 && (step_down_r & $past(
      span_barred_down
  )) == '0);

  a_span_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> (step_up_r & $past(
      transfer_barred_up
  )) == '0 && (step_down_r & $past(
      transfer_barred_down
  )) == '0);

  a_span_reversal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> (step_up_r & $past(
      reversal_barred_up
  )) == '0 && (step_down_r & $past(
      reversal_barred_down
  )) == '0);

  a_span_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear || !i_span_on || !i_link_up
      |=> recorded_r == '0);

  // The drain waits for T, judged on the sums of the visit cycle
  logic drain_barred;

  assign drain_barred = drain_visit && !drain_waited_r && allowed[int'(i_main_pos)+3]
      && (i_sums[int'(i_main_pos)+3] > bound || i_sums[int'(i_main_pos)+3] < -bound);

  a_drain_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r && $past(
      drain_barred
  ) |-> !step_up_r.h2 && !step_down_r.h2);

  a_drain_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_visit && drain_waited_r
      |-> !drain_waits);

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
      {step_valid_r, o_vga_settled}
  ));
`endif

endmodule
