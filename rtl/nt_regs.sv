// =============================================================================
// nt_regs.sv : APB4 register map, banks and interrupt
// =============================================================================

module nt_regs
  import nt_pkg::*;
  import nt_regs_pkg::*;
  import nt_preset_pkg::*;
#(
    parameter  int N_SLICE     = NT_SLICES,
    localparam int SLICE_IDX_W = $clog2(N_SLICE)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Rate in force and rate change
    output rate_e                   o_rate,
    output logic                    o_rate_busy,
    output logic                    o_restart,
    output logic                    o_tx_open,
    // APB4
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic  [     ADDR_W-1:0] i_paddr,
    input  word_t                   i_pwdata,
    input  logic  [     STRB_W-1:0] i_pstrb,
    input  logic  [     PROT_W-1:0] i_pprot,
    output word_t                   o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    output logic                    o_irq,
    // Configuration, commands and status
    output cfg_t                    o_cfg,
    output cmd_t                    o_cmd,
    input  sts_t                    i_sts,
    // Coefficient banks
    input  logic                    i_restore,
    input  logic                    i_fallback,
    output logic                    o_commit,
    output bank_t                   o_commit_bank,
    input  bank_t                   i_live,
    input  bank_t                   i_lastgood,
    // Presets
    input  logic                    i_preset_load,
    input  logic                    i_search,
    output logic                    o_preset,
    output logic                    o_preset_applied,
    // Slices
    output logic                    o_slice_wr_offset,
    output logic                    o_slice_wr_gain,
    output logic  [SLICE_IDX_W-1:0] o_slice_index,
    output ofs_t                    o_slice_offset,
    output gain_t                   o_slice_gain,
    input  ofs_t  [    N_SLICE-1:0] i_slice_offset,
    input  gain_t [    N_SLICE-1:0] i_slice_gain,
    input  ofs_t  [    N_SLICE-1:0] i_slice_lg_offset,
    input  gain_t [    N_SLICE-1:0] i_slice_lg_gain,
    // Monitor tables
    input  word_t [      N_EYE-1:0] i_eye,
    input  word_t [    N_BURST-1:0] i_burst
);

  localparam int SLICE_GAIN_LSB = 16;

  // ===========================================================================
  // APB slave
  // ===========================================================================
  waddr_t rd_addr;
  waddr_t wr_addr;
  word_t  wr_mask;
  word_t  rd_data;
  logic   rd_hit;
  logic   rd_ro;
  logic   wr;
  word_t  wr_merged;
  word_t  wr_ones;

  // ===========================================================================
  // Rate in force
  // ===========================================================================
  rate_e  rate;
  logic   rate_busy;
  logic   restart;

  nt_regs_rate u_rate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(o_cfg.ctrl.rate),
      .o_rate   (rate),
      .o_busy   (rate_busy),
      .o_restart(restart),
      .o_tx_open(o_tx_open)
  );

  assign o_rate      = rate;
  assign o_rate_busy = rate_busy;
  assign o_restart   = restart;

  nt_regs_apb u_apb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hold     (restart),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .o_rd_addr  (rd_addr),
      .i_rd_data  (rd_data),
      .i_rd_hit   (rd_hit),
      .i_rd_ro    (rd_ro),
      .o_wr       (wr),
      .o_wr_addr  (wr_addr),
      .o_wr_mask  (wr_mask),
      .o_wr_merged(wr_merged),
      .o_wr_ones  (wr_ones)
  );

  // Protection attributes are accepted and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prot;
  assign unused_prot = ^i_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Address regions
  // ===========================================================================
  logic      [BANK_REGION_W-1:0] bank_region;
  bank_idx_t                     bank_index;
  logic      [BANK_REGION_W-1:0] wr_region;
  bank_idx_t                     wr_index;
  logic                          slice_mapped;
  logic                          in_eye;
  logic                          in_burst;

  assign bank_region = rd_addr[WORD_W-1:BANK_IDX_W];
  assign bank_index = rd_addr[BANK_IDX_W-1:0];
  assign wr_region = wr_addr[WORD_W-1:BANK_IDX_W];
  assign wr_index = wr_addr[BANK_IDX_W-1:0];
  assign slice_mapped = int'(bank_index) < N_SLICE;
  assign in_eye = rd_addr[WORD_W-1:EYE_IDX_W] == RG_EYE;
  assign in_burst = rd_addr[WORD_W-1:BURST_IDX_W] == RG_BURST;

  // ===========================================================================
  // Registers and banks
  // ===========================================================================
  word_t       [ N_RW-1:0] rw_r;
  word_t       [ N_RW-1:0] rw_nxt;

  logic        [N_INT-1:0] int_status_r;
  logic        [N_INT-1:0] int_status_nxt;
  logic        [N_INT-1:0] int_set;
  logic        [N_INT-1:0] int_clear;
  logic        [N_INT-1:0] int_enable;
  logic                    irq_r;

  logic                    wr_cmd;
  logic                    wr_int_status;
  logic                    wr_shadow;
  logic                    wr_slice;
  logic                    commit_req;
  logic                    commit_req_r;
  logic                    commit_pend;
  logic                    host_commit;
  bank_t                   shadow;
  bank_t                   committed;
  logic                    preset;
  logic                    preset_applied;
  preset_idx_t             preset_index;
  logic                    restore;
  logic                    fallback;
  logic                    preset_load;

  // The sequencer's last command meets the lane reset of a rate change, which
  // drops it
  assign restore     = i_restore && !restart;
  assign fallback    = i_fallback && !restart;
  assign preset_load = i_preset_load && !restart;

  nt_regs_bank u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rate          (rate),
      .i_rate_load     (restart),
      .i_rate_busy     (rate_busy),
      .i_wr            (wr_shadow),
      .i_wr_index      (wr_index),
      .i_wr_word       (wr_merged),
      .i_commit_req    (commit_req_r),
      .i_preset_load   (preset_load),
      .i_restore       (restore),
      .i_fallback      (fallback),
      .o_shadow        (shadow),
      .o_committed     (committed),
      .o_host_commit   (host_commit),
      .o_preset_applied(preset_applied),
      .o_commit_bank   (o_commit_bank),
      .o_commit_pend   (commit_pend),
      .o_preset        (preset),
      .o_preset_index  (preset_index)
  );

  // A load reaches nt_adapt as a commit, except beside a fallback, which
  // already takes the live and last-good banks from o_commit_bank.
  assign o_commit = host_commit || (preset_applied && !fallback);
  assign o_preset = preset;
  assign o_preset_applied = preset_applied;

  // ===========================================================================
  // Read decode
  // ===========================================================================
  word_t status_word;
  word_t cdr_status_word;
  word_t seq_status_word;

  always_comb begin
    status_word = '0;
    status_word[0] = i_sts.sig_det;
    status_word[1] = i_sts.cdr_lock;
    status_word[2] = i_sts.link_up;
    status_word[3] = commit_pend;
    status_word[4] = i_sts.chk_lock;
    status_word[5] = i_sts.diverged;
    status_word[STATUS_RATE_BIT] = rate;
    status_word[STATUS_RATE_CHANGE_BIT] = rate_busy;
    status_word[8+:SEQ_STATE_W] = i_sts.seq_state;

    cdr_status_word = '0;
    cdr_status_word[PI_W-1:0] = i_sts.pi_code;
    cdr_status_word[8] = i_sts.cdr_lock;

    seq_status_word = '0;
    seq_status_word[SEQ_STATE_W-1:0] = i_sts.seq_state;
    seq_status_word[SEQ_PRESET_LSB+:PRESET_IDX_W] = preset_index;
    seq_status_word[SEQ_SEARCH_BIT] = i_search;
    seq_status_word[SEQ_PRESET_FLAG_BIT] = preset;
    seq_status_word[8+:SEQ_COUNT_W] = i_sts.rollbacks;
    seq_status_word[16+:SEQ_COUNT_W] = i_sts.fallbacks;
    seq_status_word[24+:SEQ_COUNT_W] = i_sts.timeouts;
  end

  // Read-only addresses
  logic rd_fixed_hit;
  logic rd_fixed_ro;
  logic rd_bank_hit;
  logic rd_bank_ro;

  assign rd_fixed_ro = rd_addr inside {
      WA_ID,
      WA_STATUS,
      WA_ADC_SAT_CNT,
      WA_TX_UNDERRUN_CNT,
      WA_CDR_STATUS,
      WA_CDR_INTEG,
      WA_SEQ_STATUS,
      WA_MSE,
      WA_SNR,
      WA_CHK_STATUS,
      WA_CHK_ERR_BITS,
      WA_CHK_ERR_WORDS
  };
  assign rd_fixed_hit = rd_fixed_ro || (rd_addr inside {WA_CMD, WA_INT_STATUS});
  assign rd_bank_ro = (bank_region inside {RG_LIVE, RG_COMMITTED, RG_LASTGOOD}) ||
                      (bank_region == RG_SLICE_LG && slice_mapped);
  assign rd_bank_hit = rd_bank_ro || (bank_region == RG_SHADOW) ||
                       (bank_region == RG_SLICE && slice_mapped);

  always_comb begin
    rd_hit  = rd_fixed_hit || rd_bank_hit || in_eye || in_burst;
    rd_ro   = rd_fixed_ro || rd_bank_ro || in_eye || in_burst;
    rd_data = '0;

    // Control and status
    for (int i = 0; i < N_RW; i++) begin
      if (rd_addr == RW_ADDR[i]) begin
        rd_hit  = 1'b1;
        rd_data = rw_r[i];
      end
    end

    case (rd_addr)
      WA_ID:              rd_data = ID_VALUE;
      WA_STATUS:          rd_data = status_word;
      WA_INT_STATUS:      rd_data = word_t'(int_status_r);
      WA_ADC_SAT_CNT:     rd_data = i_sts.adc_sat_cnt;
      WA_TX_UNDERRUN_CNT: rd_data = i_sts.tx_underrun_cnt;
      WA_CDR_STATUS:      rd_data = cdr_status_word;
      WA_CDR_INTEG:       rd_data = word_t'(signed'(i_sts.cdr_integ));
      WA_SEQ_STATUS:      rd_data = seq_status_word;
      WA_MSE:             rd_data = word_t'(i_sts.mse);
      WA_SNR:             rd_data = word_t'(i_sts.snr);
      WA_CHK_STATUS:      rd_data = word_t'(i_sts.chk_lock);
      WA_CHK_ERR_BITS:    rd_data = i_sts.chk_err_bits;
      WA_CHK_ERR_WORDS:   rd_data = i_sts.chk_err_words;
      default: begin
      end
    endcase

    // Banks and slices
    case (bank_region)
      RG_SHADOW:    rd_data = bank_read(shadow, bank_index);
      RG_LIVE:      rd_data = bank_read(i_live, bank_index);
      RG_COMMITTED: rd_data = bank_read(committed, bank_index);
      RG_LASTGOOD:  rd_data = bank_read(i_lastgood, bank_index);
      RG_SLICE: begin
        if (slice_mapped) begin
          rd_data[OFS_W-1:0] = unsigned'(i_slice_offset[bank_index[SLICE_IDX_W-1:0]]);
          rd_data[SLICE_GAIN_LSB+:GAIN_W] = i_slice_gain[bank_index[SLICE_IDX_W-1:0]];
        end
      end
      RG_SLICE_LG: begin
        if (slice_mapped) begin
          rd_data[OFS_W-1:0] = unsigned'(i_slice_lg_offset[bank_index[SLICE_IDX_W-1:0]]);
          rd_data[SLICE_GAIN_LSB+:GAIN_W] = i_slice_lg_gain[bank_index[SLICE_IDX_W-1:0]];
        end
      end
      default: begin
      end
    endcase

    // Monitor tables
    if (in_eye) begin
      rd_data = i_eye[rd_addr[EYE_IDX_W-1:0]];
    end
    if (in_burst) begin
      rd_data = i_burst[rd_addr[BURST_IDX_W-1:0]];
    end
  end

  // ===========================================================================
  // Write decode
  // ===========================================================================
  assign wr_cmd = wr && (wr_addr == WA_CMD);
  assign wr_int_status = wr && (wr_addr == WA_INT_STATUS);
  assign wr_shadow = wr && (wr_region == RG_SHADOW);
  assign wr_slice = wr && (wr_region == RG_SLICE);

  always_comb begin
    for (int i = 0; i < N_RW; i++) begin
      rw_nxt[i] = rw_r[i];
      if (wr && (wr_addr == RW_ADDR[i])) begin
        rw_nxt[i] = wr_merged & RW_MASK[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N_RW; i++) begin
        rw_r[i] <= RW_RESET[i];
      end
    end else begin
      rw_r <= rw_nxt;
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================
  assign commit_req = wr_cmd && wr_ones[CMD_COMMIT];

  // The commit is registered so that its select has a whole cycle to fan out
  // to every bank flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_req_r <= 1'b0;
    end else begin
      commit_req_r <= commit_req;
    end
  end
  assign o_cmd.seq_restart = wr_cmd && wr_ones[CMD_SEQ_RESTART];
  assign o_cmd.clr_cnt = wr_cmd && wr_ones[CMD_CLR_CNT];
  assign o_cmd.chk_reseed = wr_cmd && wr_ones[CMD_CHK_RESEED];

  // ===========================================================================
  // Slice writes
  // ===========================================================================
  // Slices change under hardware too, so the merge takes the live value of
  // the access phase. A field with no strobed lane is not written, and its
  // hardware update stands.
  logic  [SLICE_IDX_W-1:0] slice_index;
  ofs_t                    slice_offset;
  gain_t                   slice_gain;

  assign slice_index = wr_index[SLICE_IDX_W-1:0];
  assign slice_offset = i_slice_offset[slice_index];
  assign slice_gain = i_slice_gain[slice_index];

  assign o_slice_wr_offset = wr_slice && |wr_mask[SLICE_GAIN_LSB-1:0];
  assign o_slice_wr_gain = wr_slice && |wr_mask[DATA_W-1:SLICE_GAIN_LSB];
  assign o_slice_index = slice_index;
  assign o_slice_offset = ofs_t'((unsigned'(slice_offset) & ~wr_mask[OFS_W-1:0])
      | wr_ones[OFS_W-1:0]);
  assign o_slice_gain = (slice_gain & ~wr_mask[SLICE_GAIN_LSB+:GAIN_W])
      | wr_ones[SLICE_GAIN_LSB+:GAIN_W];

  // ===========================================================================
  // Interrupt status and line
  // ===========================================================================
  always_comb begin
    int_set = '0;
    int_set[INT_COMMIT_DONE] = host_commit;
    int_set[INT_LOS] = i_sts.events.los;
    int_set[INT_LOL] = i_sts.events.lol;
    int_set[INT_DIVERGE] = i_sts.events.diverge;
    int_set[INT_ROLLBACK] = restore;
    int_set[INT_FALLBACK] = fallback;
    int_set[INT_TIMEOUT] = i_sts.events.timeout;
    int_set[INT_TX_UNDERRUN] = i_sts.events.tx_underrun;
    int_set[INT_CHK_LOL] = i_sts.events.chk_lol;
    int_set[INT_LINK_UP] = i_sts.events.link_up;
    int_set[INT_ADC_SAT] = i_sts.events.adc_sat;
  end

  assign int_clear = wr_int_status ? wr_ones[N_INT-1:0] : '0;
  assign int_status_nxt = (int_status_r & ~int_clear) | int_set;
  assign int_enable = rw_r[RW_INT_ENABLE][N_INT-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      int_status_r <= int_status_nxt;
      irq_r        <= |(int_status_r & int_enable);
    end
  end

  assign o_irq = irq_r;

  // ===========================================================================
  // Configuration out
  // ===========================================================================
  // Loop gains of the rate in force
  profile_t profile_normal;
  profile_t profile_fast;
  word_t    cdr_normal;
  word_t    cdr_fast;

  assign cdr_normal = rate == RATE_R212 ? rw_r[RW_PROF0_CDR212] : rw_r[RW_PROF0_CDR];
  assign cdr_fast = rate == RATE_R212 ? rw_r[RW_PROF1_CDR212] : rw_r[RW_PROF1_CDR];

  assign profile_normal = profile_view(
      cdr_normal, rw_r[RW_PROF0_ADAPT], rw_r[RW_PROF0_TIMEOUT], rw_r[RW_PROF0_SNAP]
  );
  assign profile_fast = profile_view(
      cdr_fast, rw_r[RW_PROF1_ADAPT], rw_r[RW_PROF1_TIMEOUT], rw_r[RW_PROF1_SNAP]
  );

  always_comb begin
    o_cfg.ctrl = ctrl_view(rw_r[RW_CTRL]);
    o_cfg.tx_fir = tx_fir_view(rw_r[RW_TX_FIR]);
    o_cfg.sigdet = sigdet_view(rw_r[RW_SIGDET]);
    o_cfg.slice_ctrl = slice_ctrl_t'(rw_r[RW_SLICE_CTRL][$bits(slice_ctrl_t)-1:0]);
    o_cfg.profile = o_cfg.ctrl.profile ? profile_fast : profile_normal;
    o_cfg.cdr_lock = cdr_lock_t'({
      rw_r[RW_CDR_EYE][23:0], rw_r[RW_CDR_LOCK1][3:0], rw_r[RW_CDR_LOCK0]
    });
    o_cfg.freeze = freeze_t'(rw_r[RW_ADAPT_FREEZE][$bits(freeze_t)-1:0]);
    o_cfg.adapt_ctrl = adapt_ctrl_view(rw_r[RW_ADAPT_CTRL]);
    if (preset) o_cfg.adapt_ctrl.vga_target = preset_vga_target(rate, preset_index);
    o_cfg.gear = gear_view(o_cfg.ctrl.profile ? rw_r[RW_PROF1_ADAPT] : rw_r[RW_PROF0_ADAPT]);
    o_cfg.guard = guard_view(rw_r[RW_GUARD]);
    o_cfg.max_rollback = rw_r[RW_SEQ_CTRL][3:0];
    o_cfg.search_en = rw_r[RW_SEQ_CTRL][SEQ_SEARCH_EN_BIT];
    o_cfg.search_tries = rw_r[RW_SEQ_CTRL][SEQ_SEARCH_TRIES_LSB+:SEARCH_TRIES_W];
    o_cfg.mon_ctrl = mon_ctrl_view(rw_r[RW_MON_CTRL]);
    o_cfg.chk_limit = rw_r[RW_CHK_CTRL][3:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic access_write;
  assign access_write = i_psel && i_penable && i_pwrite;

  a_cmd_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cmd != '0 || commit_req) |-> access_write);

  a_slice_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_slice_wr_offset || o_slice_wr_gain) |-> access_write);

  a_ro_never_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_ro && access_write |-> !wr);

  a_error_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |=> $stable(
      rw_r
  ) && $stable(
      shadow
  ));

  // Set wins over a clear in the same cycle
  a_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int_set != '0 |=> (int_status_r & $past(
      int_set
  )) == $past(
      int_set
  ));

  a_irq_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_irq == $past(
      |(int_status_r & int_enable)
  ));

  a_commit_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    host_commit |=> int_status_r[INT_COMMIT_DONE]);

  // A preset load never sets COMMIT_DONE
  a_load_no_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    preset_applied && !int_status_r[INT_COMMIT_DONE] && !host_commit |=> !int_status_r[INT_COMMIT_DONE]);

  a_live_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> !restore && !fallback);

  a_target_in_force :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg.adapt_ctrl.vga_target == (preset ? preset_vga_target(
      rate, preset_index
  ) : rw_r[RW_ADAPT_CTRL][15:8]));

  // Nothing reaches the live bank in the lane reset cycle of a rate change
  a_restart_live_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> !o_commit && !o_preset_applied);

`endif

endmodule
