// =============================================================================
// nt_regs_pkg.sv : register map, field types and bank views
// =============================================================================

package nt_regs_pkg;

  import nt_pkg::*;

  // ===========================================================================
  // Bus and table sizes
  // ===========================================================================
  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int PROT_W = 3;
  localparam int WORD_W = ADDR_W - 2;  // word address
  localparam int N_EYE = 64;  // eye scanner bins
  localparam int N_BURST = 16;  // burst histogram bins
  localparam int N_BANK_REGS = 32;  // registers per coefficient bank
  localparam int BANK_IDX_W = $clog2(N_BANK_REGS);
  localparam int SEQ_STATE_W = 4;
  localparam int SEQ_COUNT_W = 8;
  localparam int SEARCH_TRIES_W = 2;
  localparam int MSE_W = 16;
  localparam int SNR_W = 16;
  localparam int RESTART_CYCLES = 2;  // lane reset cycle and release cycle of a rate change

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [WORD_W-1:0] waddr_t;

  localparam word_t ID_VALUE = 32'h4E54_0100;

  // ===========================================================================
  // Word addresses
  // ===========================================================================
  localparam waddr_t WA_ID = waddr_t'(12'h000 >> 2);
  localparam waddr_t WA_CTRL = waddr_t'(12'h004 >> 2);
  localparam waddr_t WA_CMD = waddr_t'(12'h008 >> 2);
  localparam waddr_t WA_STATUS = waddr_t'(12'h00C >> 2);
  localparam waddr_t WA_INT_STATUS = waddr_t'(12'h010 >> 2);
  localparam waddr_t WA_INT_ENABLE = waddr_t'(12'h014 >> 2);
  localparam waddr_t WA_TX_FIR = waddr_t'(12'h018 >> 2);
  localparam waddr_t WA_SIGDET = waddr_t'(12'h01C >> 2);
  localparam waddr_t WA_ADC_SAT_CNT = waddr_t'(12'h020 >> 2);
  localparam waddr_t WA_TX_UNDERRUN_CNT = waddr_t'(12'h024 >> 2);
  localparam waddr_t WA_SLICE_CTRL = waddr_t'(12'h028 >> 2);
  localparam waddr_t WA_PROF0_CDR = waddr_t'(12'h030 >> 2);
  localparam waddr_t WA_PROF0_ADAPT = waddr_t'(12'h034 >> 2);
  localparam waddr_t WA_PROF0_TIMEOUT = waddr_t'(12'h038 >> 2);
  localparam waddr_t WA_PROF0_SNAP = waddr_t'(12'h03C >> 2);
  localparam waddr_t WA_PROF1_CDR = waddr_t'(12'h040 >> 2);
  localparam waddr_t WA_PROF1_ADAPT = waddr_t'(12'h044 >> 2);
  localparam waddr_t WA_PROF1_TIMEOUT = waddr_t'(12'h048 >> 2);
  localparam waddr_t WA_PROF1_SNAP = waddr_t'(12'h04C >> 2);
  localparam waddr_t WA_CDR_LOCK0 = waddr_t'(12'h050 >> 2);
  localparam waddr_t WA_CDR_LOCK1 = waddr_t'(12'h054 >> 2);
  localparam waddr_t WA_CDR_STATUS = waddr_t'(12'h058 >> 2);
  localparam waddr_t WA_CDR_INTEG = waddr_t'(12'h05C >> 2);
  localparam waddr_t WA_ADAPT_FREEZE = waddr_t'(12'h060 >> 2);
  localparam waddr_t WA_ADAPT_CTRL = waddr_t'(12'h064 >> 2);
  localparam waddr_t WA_GUARD = waddr_t'(12'h068 >> 2);
  localparam waddr_t WA_SEQ_CTRL = waddr_t'(12'h06C >> 2);
  localparam waddr_t WA_SEQ_STATUS = waddr_t'(12'h070 >> 2);
  localparam waddr_t WA_MON_CTRL = waddr_t'(12'h080 >> 2);
  localparam waddr_t WA_MSE = waddr_t'(12'h084 >> 2);
  localparam waddr_t WA_SNR = waddr_t'(12'h088 >> 2);
  localparam waddr_t WA_CHK_STATUS = waddr_t'(12'h08C >> 2);
  localparam waddr_t WA_CHK_ERR_BITS = waddr_t'(12'h090 >> 2);
  localparam waddr_t WA_CHK_ERR_WORDS = waddr_t'(12'h094 >> 2);
  localparam waddr_t WA_CHK_CTRL = waddr_t'(12'h098 >> 2);
  localparam waddr_t WA_CDR_EYE = waddr_t'(12'h0A4 >> 2);
  localparam waddr_t WA_PROF0_CDR212 = waddr_t'(12'h0A8 >> 2);
  localparam waddr_t WA_PROF1_CDR212 = waddr_t'(12'h0AC >> 2);

  // Regions, matched on the word address above the index bits
  localparam int BANK_REGION_W = WORD_W - BANK_IDX_W;
  localparam logic [BANK_REGION_W-1:0] RG_SHADOW = BANK_REGION_W'(12'h100 >> 7);
  localparam logic [BANK_REGION_W-1:0] RG_LIVE = BANK_REGION_W'(12'h180 >> 7);
  localparam logic [BANK_REGION_W-1:0] RG_COMMITTED = BANK_REGION_W'(12'h200 >> 7);
  localparam logic [BANK_REGION_W-1:0] RG_LASTGOOD = BANK_REGION_W'(12'h280 >> 7);
  localparam logic [BANK_REGION_W-1:0] RG_SLICE = BANK_REGION_W'(12'h400 >> 7);
  localparam logic [BANK_REGION_W-1:0] RG_SLICE_LG = BANK_REGION_W'(12'h480 >> 7);

  localparam int EYE_IDX_W = $clog2(N_EYE);
  localparam int EYE_REGION_W = WORD_W - EYE_IDX_W;
  localparam logic [EYE_REGION_W-1:0] RG_EYE = EYE_REGION_W'(12'h600 >> 8);

  localparam int BURST_IDX_W = $clog2(N_BURST);
  localparam int BURST_REGION_W = WORD_W - BURST_IDX_W;
  localparam logic [BURST_REGION_W-1:0] RG_BURST = BURST_REGION_W'(12'h700 >> 6);

  // ===========================================================================
  // RW register table
  // ===========================================================================
  localparam int RW_CTRL = 0;
  localparam int RW_INT_ENABLE = 1;
  localparam int RW_TX_FIR = 2;
  localparam int RW_SIGDET = 3;
  localparam int RW_SLICE_CTRL = 4;
  localparam int RW_PROF0_CDR = 5;
  localparam int RW_PROF0_ADAPT = 6;
  localparam int RW_PROF0_TIMEOUT = 7;
  localparam int RW_PROF0_SNAP = 8;
  localparam int RW_PROF1_CDR = 9;
  localparam int RW_PROF1_ADAPT = 10;
  localparam int RW_PROF1_TIMEOUT = 11;
  localparam int RW_PROF1_SNAP = 12;
  localparam int RW_CDR_LOCK0 = 13;
  localparam int RW_CDR_LOCK1 = 14;
  localparam int RW_ADAPT_FREEZE = 15;
  localparam int RW_ADAPT_CTRL = 16;
  localparam int RW_GUARD = 17;
  localparam int RW_SEQ_CTRL = 18;
  localparam int RW_MON_CTRL = 19;
  localparam int RW_CHK_CTRL = 20;
  localparam int RW_CDR_EYE = 21;
  localparam int RW_PROF0_CDR212 = 22;
  localparam int RW_PROF1_CDR212 = 23;
  localparam int N_RW = 24;

  localparam waddr_t RW_ADDR[N_RW] = '{
      WA_CTRL,
      WA_INT_ENABLE,
      WA_TX_FIR,
      WA_SIGDET,
      WA_SLICE_CTRL,
      WA_PROF0_CDR,
      WA_PROF0_ADAPT,
      WA_PROF0_TIMEOUT,
      WA_PROF0_SNAP,
      WA_PROF1_CDR,
      WA_PROF1_ADAPT,
      WA_PROF1_TIMEOUT,
      WA_PROF1_SNAP,
      WA_CDR_LOCK0,
      WA_CDR_LOCK1,
      WA_ADAPT_FREEZE,
      WA_ADAPT_CTRL,
      WA_GUARD,
      WA_SEQ_CTRL,
      WA_MON_CTRL,
      WA_CHK_CTRL,
      WA_CDR_EYE,
      WA_PROF0_CDR212,
      WA_PROF1_CDR212
  };

  localparam word_t RW_MASK[N_RW] = '{
      32'h0000_FFFF,  // CTRL
      32'h0000_07FF,  // INT_ENABLE
      32'h3F3F_3F3F,  // TX_FIR
      32'h00FF_FF0F,  // SIGDET
      32'h0000_0003,  // SLICE_CTRL
      32'h1F1F_FFFF,  // PROF0_CDR
      32'h777F_FF0F,  // PROF0_ADAPT
      32'hFFFF_FFFF,  // PROF0_TIMEOUT
      32'h0000_FFFF,  // PROF0_SNAP
      32'h1F1F_FFFF,  // PROF1_CDR
      32'h777F_FF0F,  // PROF1_ADAPT
      32'hFFFF_FFFF,  // PROF1_TIMEOUT
      32'h0000_FFFF,  // PROF1_SNAP
      32'hFFFF_FFFF,  // CDR_LOCK0
      32'h0000_000F,  // CDR_LOCK1
      32'h1FFF_FFFF,  // ADAPT_FREEZE
      32'h0000_FF01,  // ADAPT_CTRL
      32'h03FF_FFFF,  // GUARD
      32'h0000_031F,  // SEQ_CTRL
      32'h0000_0F0F,  // MON_CTRL
      32'h0000_000F,  // CHK_CTRL
      32'h00FF_FFFF,  // CDR_EYE
      32'h1F1F_FFFF,  // PROF0_CDR212
      32'h1F1F_FFFF  // PROF1_CDR212
  };

  localparam word_t RW_RESET[N_RW] = '{
      32'h0000_0000,  // CTRL
      32'h0000_0000,  // INT_ENABLE
      32'h0000_1500,  // TX_FIR        MAIN 21
      32'h0008_1004,  // SIGDET        WIN 4, ON 16, OFF 8
      32'h0000_0000,  // SLICE_CTRL
      32'h020A_866E,  // PROF0_CDR     14, 6, 10, 2, FD 3, 4
      32'h2108_0806,  // PROF0_ADAPT   WIN 6, DEAD_ZONE 8, SLICE_WIN 8, TRK 0, 1, 2
      32'h8040_2040,  // PROF0_TIMEOUT 64, 32, 64, 128
      32'h0000_2010,  // PROF0_SNAP    16, 32
      32'h040C_888F,  // PROF1_CDR     15, 8, 12, 4, FD 4, 4
      32'h412A_0804,  // PROF1_ADAPT   WIN 4, DEAD_ZONE 8, SLICE_WIN 10, TRK 2, 1, 4
      32'h4020_1020,  // PROF1_TIMEOUT 32, 16, 32, 64
      32'h0000_1008,  // PROF1_SNAP    8, 16
      32'h8010_2010,  // CDR_LOCK0     16, 32, 16, 128
      32'h0000_0004,  // CDR_LOCK1     WIN 4
      32'h0000_0000,  // ADAPT_FREEZE
      32'h0000_1A00,  // ADAPT_CTRL    VGA_TARGET 26
      32'h0020_1000,  // GUARD         MSE_LIMIT 4096, MIN_SPACING 32
      32'h0000_0114,  // SEQ_CTRL      MAX_ROLLBACK 4, SEARCH_EN 1, SEARCH_TRIES 1
      32'h0000_0406,  // MON_CTRL      MSE_WIN 6, EYE_DWELL 4
      32'h0000_0004,  // CHK_CTRL      LIMIT 4
      32'h0040_2028,  // CDR_EYE       THR 40, LOCK 32, UNLOCK 64
      32'h0008_846C,  // PROF0_CDR212  12, 4, 8, 0, FD 3, 4
      32'h020A_868D  // PROF1_CDR212  13, 6, 10, 2, FD 4, 4
  };

  // ===========================================================================
  // Sequencer fields
  // ===========================================================================
  localparam int SEQ_SEARCH_EN_BIT = 4;  // SEQ_CTRL
  localparam int SEQ_SEARCH_TRIES_LSB = 8;  // SEQ_CTRL
  localparam int SEQ_PRESET_LSB = 4;  // SEQ_STATUS
  localparam int SEQ_SEARCH_BIT = 6;  // SEQ_STATUS
  localparam int SEQ_PRESET_FLAG_BIT = 7;  // SEQ_STATUS

  // ===========================================================================
  // Rate fields
  // ===========================================================================
  localparam int STATUS_RATE_BIT = 6;
  localparam int STATUS_RATE_CHANGE_BIT = 7;

  // ===========================================================================
  // Command bits
  // ===========================================================================
  localparam int CMD_COMMIT = 0;
  localparam int CMD_SEQ_RESTART = 1;
  localparam int CMD_CLR_CNT = 2;
  localparam int CMD_CHK_RESEED = 3;

  // ===========================================================================
  // Interrupt bits
  // ===========================================================================
  localparam int INT_COMMIT_DONE = 0;
  localparam int INT_LOS = 1;
  localparam int INT_LOL = 2;
  localparam int INT_DIVERGE = 3;
  localparam int INT_ROLLBACK = 4;
  localparam int INT_FALLBACK = 5;
  localparam int INT_TIMEOUT = 6;
  localparam int INT_TX_UNDERRUN = 7;
  localparam int INT_CHK_LOL = 8;
  localparam int INT_LINK_UP = 9;
  localparam int INT_ADC_SAT = 10;
  localparam int N_INT = 11;

  // ===========================================================================
  // Control fields to the units
  // ===========================================================================
  typedef struct packed {
    rate_e   rate;
    logic    eye_en;
    logic    slice_adapt_en;
    logic    adapt_en;
    logic    cdr_track;
    logic    cdr_en;
    logic    seq_en;
    logic    profile;
    logic    chk_en;
    logic    chk_pat;
    tx_src_e tx_src;
    logic    tx_precode;
    logic    rx_invert;
    logic    rx_precode;
    logic    loopback;
  } ctrl_t;

  typedef struct packed {
    txtap_t post2;
    txtap_t post1;
    txtap_t main;
    txtap_t pre;
  } tx_fir_t;

  typedef struct packed {
    logic [7:0] off;
    logic [7:0] on;
    logic [3:0] win;
  } sigdet_t;

  typedef struct packed {
    logic gain_freeze;
    logic offset_freeze;
  } slice_ctrl_t;

  typedef struct packed {
    logic [7:0] eye_unlock;
    logic [7:0] eye_lock;
    logic [7:0] eye_thr;
    logic [3:0] win;
    logic [7:0] mov_unlock;
    logic [7:0] mov_lock;
    logic [7:0] bal_unlock;
    logic [7:0] bal_lock;
  } cdr_lock_t;

  typedef struct packed {
    logic               h2;
    logic               vga;
    logic               levels;
    logic               a;
    logic               h1;
    logic [NT_TAPS-1:0] tap;
  } freeze_t;

  typedef struct packed {
    logic [7:0] vga_target;
    logic       main_en;
  } adapt_ctrl_t;

  // Tracking gear of a profile, from PROFn_ADAPT
  typedef struct packed {
    logic [2:0] trk_slice;
    logic [2:0] trk_dz;
    logic [2:0] trk_win;
  } gear_t;

  typedef struct packed {
    logic [LVL_W-1:0] min_spacing;
    logic [15:0]      mse_limit;
  } guard_t;

  typedef struct packed {
    logic [3:0] eye_dwell;
    logic [3:0] mse_win;
  } mon_ctrl_t;

  typedef struct packed {
    ctrl_t       ctrl;
    tx_fir_t     tx_fir;
    sigdet_t     sigdet;
    slice_ctrl_t slice_ctrl;
    profile_t    profile;       // selected by ctrl.profile
    cdr_lock_t   cdr_lock;
    freeze_t     freeze;
    adapt_ctrl_t adapt_ctrl;
    gear_t       gear;          // selected by ctrl.profile
    guard_t      guard;
    logic [3:0]  max_rollback;
    logic        search_en;
    logic [1:0]  search_tries;
    mon_ctrl_t   mon_ctrl;
    logic [3:0]  chk_limit;
  } cfg_t;

  // Command pulses, high in the access phase of a CMD write
  typedef struct packed {
    logic chk_reseed;
    logic clr_cnt;
    logic seq_restart;
  } cmd_t;

  // ===========================================================================
  // Status and counters from the units
  // ===========================================================================
  // Event pulses behind INT_STATUS. ROLLBACK, FALLBACK and COMMIT_DONE are
  // set from the bank requests, so they have no pulse here.
  typedef struct packed {
    logic adc_sat;
    logic link_up;
    logic chk_lol;
    logic tx_underrun;
    logic timeout;
    logic diverge;
    logic lol;
    logic los;
  } event_t;

  typedef struct packed {
    logic                      sig_det;
    logic                      cdr_lock;
    logic                      link_up;
    logic                      chk_lock;
    logic                      diverged;
    logic [SEQ_STATE_W-1:0]    seq_state;
    logic [SEQ_COUNT_W-1:0]    rollbacks;
    logic [SEQ_COUNT_W-1:0]    fallbacks;
    logic [SEQ_COUNT_W-1:0]    timeouts;
    pi_code_t                  pi_code;
    logic signed [INTEG_W-1:0] cdr_integ;
    word_t                     adc_sat_cnt;
    word_t                     tx_underrun_cnt;
    word_t                     chk_err_bits;
    word_t                     chk_err_words;
    logic [MSE_W-1:0]          mse;
    logic [SNR_W-1:0]          snr;
    event_t                    events;
  } sts_t;

  // ===========================================================================
  // Adaptation step masks, one bit per coefficient of a bank
  // ===========================================================================
  typedef struct packed {
    logic                 h2;
    logic                 vga;
    logic [NT_LEVELS-1:0] level;
    logic                 a;
    logic                 h1;
    logic [NT_TAPS-1:0]   tap;
  } coef_mask_t;

  // ===========================================================================
  // Register views
  // ===========================================================================
  // Each view reads only the field bits of its word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctrl_t ctrl_view(word_t word);
    return ctrl_t'(word[$bits(ctrl_t)-1:0]);
  endfunction

  function automatic tx_fir_t tx_fir_view(word_t word);
    tx_fir_t fir;
    fir.pre   = txtap_t'(word[5:0]);
    fir.main  = txtap_t'(word[13:8]);
    fir.post1 = txtap_t'(word[21:16]);
    fir.post2 = txtap_t'(word[29:24]);
    return fir;
  endfunction

  function automatic sigdet_t sigdet_view(word_t word);
    sigdet_t sigdet;
    sigdet.win = word[3:0];
    sigdet.on  = word[15:8];
    sigdet.off = word[23:16];
    return sigdet;
  endfunction

  function automatic profile_t profile_view(word_t cdr, word_t adapt, word_t timeout, word_t snap);
    profile_t profile;
    profile.kp_acq        = cdr[4:0];
    profile.ki_acq        = cdr[12:8];
    profile.fd_step       = cdr[7:5];
    profile.fd_thr        = cdr[15:13];
    profile.kp_trk        = cdr[20:16];
    profile.ki_trk        = cdr[28:24];
    profile.adapt_win     = adapt[3:0];
    profile.dead_zone     = adapt[15:8];
    profile.slice_win     = adapt[19:16];
    profile.to_sd         = timeout[7:0];
    profile.to_vga        = timeout[15:8];
    profile.to_cdr        = timeout[23:16];
    profile.to_adapt      = timeout[31:24];
    profile.snap_interval = snap[7:0];
    profile.snap_clean    = snap[15:8];
    return profile;
  endfunction

  function automatic gear_t gear_view(word_t adapt);
    gear_t gear;
    gear.trk_win   = adapt[22:20];
    gear.trk_dz    = adapt[26:24];
    gear.trk_slice = adapt[30:28];
    return gear;
  endfunction

  function automatic adapt_ctrl_t adapt_ctrl_view(word_t word);
    adapt_ctrl_t adapt;
    adapt.main_en    = word[0];
    adapt.vga_target = word[15:8];
    return adapt;
  endfunction

  function automatic guard_t guard_view(word_t word);
    guard_t guard;
    guard.mse_limit   = word[15:0];
    guard.min_spacing = word[25:16];
    return guard;
  endfunction

  function automatic mon_ctrl_t mon_ctrl_view(word_t word);
    mon_ctrl_t mon;
    mon.mse_win   = word[3:0];
    mon.eye_dwell = word[11:8];
    return mon;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Bank layout
  // ===========================================================================
  localparam int BANK_DFE = NT_TAPS;  // 0x60
  localparam int BANK_A = NT_TAPS + 1;  // 0x64
  localparam int BANK_LEVEL = NT_TAPS + 2;  // 0x68 .. 0x74
  localparam int BANK_ANALOG = BANK_LEVEL + NT_LEVELS;  // 0x78
  localparam int BANK_CFG = BANK_ANALOG + 1;  // 0x7C
  localparam int ANALOG_CTLE_LSB = 8;
  localparam int DFE_H2_LSB = 16;
  localparam int CFG_MODE_BIT = 8;

  typedef logic [BANK_IDX_W-1:0] bank_idx_t;

  function automatic word_t bank_read(bank_t bank, bank_idx_t index);
    word_t word;
    word = '0;
    if (int'(index) < NT_TAPS) begin
      word[TAP_W-1:0] = unsigned'(bank.coef.ffe[index]);
    end else if (int'(index) == BANK_DFE) begin
      word[H1_W-1:0] = unsigned'(bank.coef.h1);
      word[DFE_H2_LSB+:H2_W] = unsigned'(bank.coef.h2);
    end else if (int'(index) == BANK_A) begin
      word[A_W-1:0] = bank.coef.a;
    end else if (int'(index) < BANK_ANALOG) begin
      word[LVL_W-1:0] = unsigned'(bank.coef.level[int'(index)-BANK_LEVEL]);
    end else if (int'(index) == BANK_ANALOG) begin
      word[VGA_W-1:0] = bank.vga;
      word[ANALOG_CTLE_LSB+:CTLE_W] = bank.ctle;
    end else if (int'(index) == BANK_CFG) begin
      word[MAIN_W-1:0]   = bank.coef.main_pos;
      word[CFG_MODE_BIT] = bank.coef.mode;
    end
    return word;
  endfunction

  // A bank write reads only the field bits of the word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_write(bank_t bank, bank_idx_t index, word_t word);
    bank_t next;
    next = bank;
    if (int'(index) < NT_TAPS) begin
      next.coef.ffe[index] = tap_t'(word[TAP_W-1:0]);
    end else if (int'(index) == BANK_DFE) begin
      next.coef.h1 = h1_t'(word[H1_W-1:0]);
      next.coef.h2 = h2_t'(word[DFE_H2_LSB+:H2_W]);
    end else if (int'(index) == BANK_A) begin
      next.coef.a = word[A_W-1:0];
    end else if (int'(index) < BANK_ANALOG) begin
      next.coef.level[int'(index)-BANK_LEVEL] = level_t'(word[LVL_W-1:0]);
    end else if (int'(index) == BANK_ANALOG) begin
      next.vga  = word[VGA_W-1:0];
      next.ctle = word[ANALOG_CTLE_LSB+:CTLE_W];
    end else if (int'(index) == BANK_CFG) begin
      next.coef.main_pos = word[MAIN_W-1:0];
      next.coef.mode     = det_mode_e'(word[CFG_MODE_BIT]);
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
