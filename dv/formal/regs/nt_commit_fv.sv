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
    input rate_e     i_rate_request,
    input logic      i_wr,
    input bank_idx_t i_wr_index,
    input word_t     i_wr_word,
    input logic      i_commit_req,
    input logic      i_preset_load,
    input logic      i_restore,
    input logic      i_fallback
);

  rate_e       rate;
  logic        rate_busy;
  logic        rate_load;
  bank_t       shadow;
  bank_t       committed;
  bank_t       commit_bank;
  logic        commit;
  logic        commit_pend;
  logic        load;
  logic        preset;
  preset_idx_t index;

  nt_regs_rate u_rate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_rate_request),
      .o_rate   (rate),
      .o_busy   (rate_busy),
      .o_restart(rate_load),
      .o_tx_open()
  );

  nt_regs_bank u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rate          (rate),
      .i_rate_load     (rate_load),
      .i_rate_busy     (rate_busy),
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
  // and fallback in a cycle, and never in two consecutive cycles. The rate
  // request is free.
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
  // A request makes a commit pending and an application ends it. Requests
  // that arrive while a rate change holds a commit merge into it. wait_r
  // counts the cycles outside a change that a pending commit has waited.
  logic       pending_r;
  logic       pending;
  logic       merge_ok_r;
  logic [1:0] wait_r;

  assign pending = pending_r || i_commit_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= 1'b0;
      merge_ok_r <= 1'b0;
      wait_r     <= '0;
    end else begin
      pending_r  <= pending && !commit;
      merge_ok_r <= pending && !commit && (merge_ok_r || rate_busy);
      if (!pending || commit || rate_busy) wait_r <= '0;
      else if (wait_r != '1) wait_r <= wait_r + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Each request is applied once, in the first cycle after a rate change that
  // held it or at most one cycle late otherwise, never in a cycle that
  // restores, falls back or changes the rate, and the committed bank changes
  // only by a commit, a preset load or the rate change.
  logic checking_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checking_r <= 1'b1;
  end

  assign check = checking_r && i_rst_n;

  bank_t shadow_r;
  bank_t committed_r;
  rate_e rate_r;
  logic  commit_r;
  logic  load_r;
  logic  rate_load_r;

  always_ff @(posedge i_clk) begin
    shadow_r    <= shadow;
    committed_r <= committed;
    rate_r      <= rate;
    commit_r    <= check && commit;
    load_r      <= check && load;
    rate_load_r <= check && rate_load;
  end

  a_applied_once :
  assert property (@(posedge i_clk) !check || !commit || pending);

  a_merge_in_change :
  assert property (@(posedge i_clk) !check || !(i_commit_req && pending_r) || merge_ok_r);

  a_applied_in_time :
  assert property (@(posedge i_clk) !check || wait_r <= 2'd1);

  a_alone_on_bank :
  assert property (@(posedge i_clk) !check || !(commit && (i_restore || i_fallback || rate_busy)));

  a_pending_flag :
  assert property (@(posedge i_clk) !check || commit_pend == pending_r);

  a_whole_set :
  assert property (@(posedge i_clk) !(check && commit_r) || committed == shadow_r);

  a_no_other_change :
  assert property (@(posedge i_clk) !(check && checking_r && !commit_r && !load_r && !rate_load_r
      && $past(check)) || committed == committed_r);

  a_commit_bank :
  assert property (@(posedge i_clk) !check || commit_bank == (rate_load ? reset_bank(rate) :
      commit ? shadow : load ? preset_bank(rate, preset_next(index)) : committed));

  // A preset load is applied only with the flag set, no commit outstanding
  // and no restore or rate load, and it loads the whole next preset of the
  // rate in force
  a_load_arbitration :
  assert property (@(posedge i_clk)
      !check || load == (i_preset_load && preset && !pending && !i_restore && !rate_load));

  a_load_whole :
  assert property (@(posedge i_clk) !(check && load_r) || committed == preset_bank(rate_r, index));

  // The rate change loads the reset set of the new rate and points the
  // search at its P0
  a_rate_load_whole :
  assert property (@(posedge i_clk)
      !(check && rate_load_r) || committed == reset_bank(rate) && preset && index == PRESET_FIRST);

  a_flag_cleared :
  assert property (@(posedge i_clk) !(check && commit_r) || !preset);

  // A preset load is never a host commit applied
  a_load_not_commit :
  assert property (@(posedge i_clk) !check || !(load && commit));

  a_index_legal :
  assert property (@(posedge i_clk) !check || int'(index) < N_PRESETS);

endmodule
