// =============================================================================
// nt_commit_fv.sv : every commit applied once, whole, alone on the bank
// =============================================================================

module nt_commit_fv
  import nt_pkg::*;
  import nt_regs_pkg::*;
  import nt_preset_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_wr,
    input bank_idx_t i_wr_index,
    input word_t     i_wr_word,
    input logic      i_commit_req,
    input logic      i_preset_load,
    input logic      i_restore,
    input logic      i_fallback
);

  bank_t shadow;
  bank_t committed;
  bank_t commit_bank;
  logic  commit;
  logic  commit_pend;
  logic  load;
  logic  preset;
  preset_idx_t index;

  nt_regs_bank u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr            (i_wr),
      .i_wr_index      (i_wr_index),
      .i_wr_word       (i_wr_word),
      .i_commit_req    (i_commit_req),
      .i_preset_load   (i_preset_load),
      .i_restore       (i_restore),
      .i_fallback      (i_fallback),
      .o_shadow        (shadow),
      .o_committed     (committed),
      .o_host_commit   (commit),
      .o_preset_applied(load),
      .o_commit_bank   (commit_bank),
      .o_commit_pend   (commit_pend),
      .o_preset        (preset),
      .o_preset_index  (index)
  );

  // ===========================================================================
  // Environment of the specification
  // ===========================================================================
  // A CMD write takes a setup and an access cycle, so commit requests are
  // at least two cycles apart. The sequencer issues at most one of restore
  // and fallback in a cycle, and never in two consecutive cycles.
  logic request_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    request_r <= i_rst_n && i_commit_req;
    busy_r    <= i_rst_n && (i_restore || i_fallback);
  end

  m_request_spacing :
  assume property (@(posedge i_clk) !(request_r && i_commit_req));

  m_one_command :
  assume property (@(posedge i_clk) !(i_restore && i_fallback));

  m_busy_spacing :
  assume property (@(posedge i_clk) !(busy_r && (i_restore || i_fallback)));

  // ===========================================================================
  // Outstanding commits
  // ===========================================================================
  // A request adds one and an application takes one away. wait_r counts the
  // cycles an outstanding commit has waited.
  logic [1:0] outstanding_r;
  logic [1:0] wait_r;
  logic [1:0] outstanding;

  assign outstanding = outstanding_r + 2'(i_commit_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      wait_r        <= '0;
    end else begin
      outstanding_r <= outstanding - 2'(commit);
      if (outstanding - 2'(commit) == '0) wait_r <= '0;
      else if (wait_r != '1) wait_r <= wait_r + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Each request is applied exactly once, at most one cycle late, never in a
  // cycle that restores or falls back, and the committed bank changes only
  // by a commit, which loads the whole shadow bank of its cycle.
  logic checking_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  assign check = checking_r && i_rst_n;

  bank_t shadow_r;
  bank_t committed_r;
  logic  commit_r;
  logic  load_r;

  always_ff @(posedge i_clk) begin
    shadow_r    <= shadow;
    committed_r <= committed;
    commit_r    <= check && commit;
    load_r      <= check && load;
  end

  a_applied_once :
  assert property (@(posedge i_clk) !check || (!commit || outstanding != '0) && outstanding <= 2'd1);

  a_applied_in_time :
  assert property (@(posedge i_clk) !check || wait_r <= 2'd1);

  a_alone_on_bank :
  assert property (@(posedge i_clk) !check || !(commit && (i_restore || i_fallback)));

  a_pending_flag :
  assert property (@(posedge i_clk) !check || commit_pend == (outstanding_r != '0));

  a_whole_set :
  assert property (@(posedge i_clk) !(check && commit_r) || committed == shadow_r);

  a_no_other_change :
  assert property (@(posedge i_clk)
      !(check && checking_r && !commit_r && !load_r && $past(check)) || committed == committed_r);

  a_commit_bank :
  assert property (@(posedge i_clk) !check || commit_bank == (commit ? shadow :
      load ? preset_bank(preset_next(index)) : committed));

  // A preset load is applied only with the flag set, no commit outstanding
  // and no restore, and it loads the whole next preset
  a_load_arbitration :
  assert property (@(posedge i_clk)
      !check || load == (i_preset_load && preset && outstanding == '0 && !i_restore));

  a_load_whole :
  assert property (@(posedge i_clk) !(check && load_r) || committed == preset_bank(index));

  a_flag_cleared :
  assert property (@(posedge i_clk) !(check && commit_r) || !preset);

  // A preset load is never a host commit applied
  a_load_not_commit :
  assert property (@(posedge i_clk) !check || !(load && commit));

  a_index_legal :
  assert property (@(posedge i_clk) !check || int'(index) < N_PRESETS);

endmodule
