# Nitre-DSP

Nitre-DSP is the DSP of one PAM4 SerDes lane at 106.25 Gb/s (R106) or 212.5
Gb/s (R212), written in SystemVerilog. It moves a word of 320 symbol positions
per cycle in each direction at 332.03 MHz, the only clock in the block, which
is the 53.125 GBd line rate divided by 160 and the 106.25 GBd line rate
divided by 320. The rate is a register field (`CTRL.RATE`): in R106 the lower
160 symbols of every word are active and the lane behaves as a 160-symbol
lane with the two-tap DFE, and in R212 all 320 are. The block
is built once for both rates. The interface is specified in the Nitre-DSP Lane
Interface Specification (in `doc/`), and software sees the block through the
register header `sw/nt_regs.h`.

```
                 +--------------------------- nt_top ----------------------------+
 i_adc_data ---->| nt_rxfe --> nt_ffe --+--> nt_lbdfe --+--> nt_dec ------------>|--> o_rx_data
 (320 x 8)       |    ^                 |        |       |   (select, decode,    |    (640 bits)
                 |    | loopback        +--> nt_mlse ----+    Gray demap)        |
                 |    |                          |errors                          |
                 |    |          +---------------+-------------+                  |
                 |    |          v               v             v                  |
 o_pi_code  <----|----|------ nt_cdr         nt_adapt        nt_mon               |
 o_vga_code <----|----|----------------------- (live bank)                         |
 o_rate     <----|----|--------------------------^-------- rate in force           |
 i_tx_data  ---->| nt_tx ---------------------------------------------------------|--> o_dac_data
 (640 bits)      |                   nt_seq ----+---- nt_regs <-- APB4            |    (320 x 7)
                 +----------------------------------------------------------------+
```

## Features

- 320 symbol positions per cycle, one clock, no stalls, fixed latency after
  every reset, the same in both rates.
- Two line rates from one build: R106 (53.125 GBd, symbols 0 to 159 active,
  the upper half of every input ignored and of every output zero) and R212
  (106.25 GBd, all 320). Every value carried into the next word comes from
  the last active symbol through one 2:1 rate mux, every count counts active
  symbols, and thresholds compared with sums over a word keep their
  per-symbol meaning. Each rate has its own reset set, preset ladder and CDR
  loop gains. A rate change is a lane restart: the host handshake closes,
  words already taken leave in the old rate, and the lane starts again as
  after a reset in the new rate, with the registers, the shadow bank and the
  CDR phase kept. `o_rate` tells the PHY the rate in force, whose
  interpolator step is 1/64 of the 53.125 GBd UI in both rates.
- ADC front end with per-slice offset and gain correction for a 32-slice
  interleaved 8-bit ADC, background slice adaptation, saturation counter and
  signal detect.
- 24-tap FFE with the main cursor in any of the first 8 positions, radix-8
  Booth products in carry-save form and one carry-propagate add.
- Two-tap loop-break DFE with 40 segments of 8 symbols and 16 sub-chains
  each, one per seed pair of earlier decisions, equal to a serial two-tap DFE
  on every symbol, with a look-ahead tree in two halves composed at the root,
  a seed loop of one 16:1 mux behind one 2:1 rate mux and the feedback formed
  exactly at 13 bits. With h2 = 0 it decides as the one-tap DFE of release
  1.0.
- Four-state sequence detector for a 1+aD target with 16-step look-ahead in
  20 blocks of 16,
  selectable against the DFE per coefficient set.
- Baud-rate clock recovery: sign-sign Mueller-Muller votes over the active
  symbols,
  second-order loop with a one-step PI code, a slip detector that pulls in the
  frequency at either sign while the loop acquires, and a lock detector that
  reports lock only with a settled loop and an open eye.
- Time-shared sign-sign LMS adaptation of the FFE taps, h1, h2, a, the levels
  and the VGA code, with freeze masks, a divergence guard armed once the lane
  has converged, a tracking gear that slows the loops once the lane is up,
  and the outer level held as the gain reference while the main tap adapts.
  h2 adapts from reset.
- A rule on the DFE span in DFE mode: the FFE tap on the second post-cursor
  is driven toward zero so that h2 takes that post-cursor over, and once the
  link is up an FFE tap does not step with its DFE partner on one window and
  a coefficient reverses its last step only on a strong correlation, so no
  coefficient toggles from window to window in tracking.
- Start-up and recovery sequencer with staged adaptation, candidate and
  last-good snapshots, rollback and fallback to the committed set. Link-up
  needs lock, an open eye and a steady MSE, and a slip or a closed eye in
  tracking takes the link down. The second adaptation stage ends early,
  as a stage timeout, when its adaptation stalls with the eye closed.
- Bring-up without the host: a ladder of three channel-class presets (25, 20
  and 15 dB at the Nyquist frequency of each rate, each a whole coefficient set with its VGA target and
  CTLE code) that the sequencer steps on failed acquisition tries, with a VGA
  fit check (5 codes below, 7 above the preset's code, in VGA and CDR
  acquisition) that leaves a preset of another class before its stages. A
  host commit ends the search.
- Monitors: PRBS checker with auto-lock, error-burst histogram, MSE and SNR
  estimate and a 64-bin eye scanner.
- 1/(1+D) precoder and decoder, Gray mapping, polarity inversion.
- PRBS-15/31 generator, 4-tap TX FIR and near-end loopback.
- APB4 registers with shadow, committed, live, candidate and last-good
  coefficient banks and atomic commit at a word boundary.
- A set committed in MLSE mode with h2 not zero runs in DFE mode while h2
  moves one LSB per adaptation window to the FFE, waiting at most one window
  at a time for the FFE tap on the second post-cursor, then switches to MLSE
  mode.

## Repository

| Path | Content |
|---|---|
| `rtl/` | SystemVerilog, one module per file, a `.f` list per unit and `nt_top.f` for the whole block, `nt_lint.vlt` with the lint waivers |
| `sw/nt_regs.h` | C register header |
| `doc/interface.rst` | interface specification: ports, formats, rules, register map, bring-up |
| `doc/units/` | one microarchitecture document per unit, with the cycle-exact rules the specification cites |
| `doc/design_review.rst` | review findings with their covering tests |
| `doc/verification.rst`, `doc/channel_model.rst` | test plan, reference model, coverage and testbench channel models |
| `dv/model/` | bit-accurate NumPy model of the lane, channel, ADC and double-precision receiver models |
| `dv/tests/top/`, `dv/tests/unit/` | cocotb tests of `nt_top`, unit testbenches of `nt_lbdfe`, `nt_mlse` and `nt_cdr`, and simulations of the proof harnesses |
| `dv/tests/cases/` | the fault campaign list and its drawing script, the preset solver and the generator of the PRBS mask tables (`rtl/nt_prbs_pkg.sv`) |
| `dv/cover/` | cover points bound into `nt_top`, coverage exclusions and report |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | mutant table, draw and run scripts |
| `syn/` | Yosys and OpenSTA scripts, constraints, layout configuration and report |

## Using it

Test command: `make ci`

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size (320) and 64-symbol builds |
| `make test` | model self-checks, then every cocotb test case as its own simulation on the coverage builds, longest first; the top-level cases that measure a target or whose stimulus is set on 160-symbol words run on the full-size top and the others on the 64-symbol top (`WHOLE_TOP=1` runs all at full size) |
| `make coverage` | `make test`, then line, branch and cover-point figures of `rtl/` with the exclusions of `dv/cover/exclusions.tsv` |
| `make elab` | Yosys structural checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs |
| `make mutants` | one-line RTL faults of `dv/mutants/table.tsv` against their catching tests |
| `make ci` | lint, elab, test with the coverage report, formal and mutants side by side, step times in `build/ci-times.txt` |
| `make synth UNIT=<unit> PARAMS=...` | Yosys to ASAP7 and OpenSTA at the slow corner (outside CI) |
| `make pnr UNIT=<unit>` | OpenROAD flow on one unit, or on every unit without `UNIT`, at the sizes of `PNR_UNITS`, from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc` (outside CI) |
| `make pnr-report UNIT=<unit>` | layout figures of a finished unit; fails on a missing report or a missed target |
| `make eqy UNIT=<unit> REV=<commit>` | eqy between the unit's RTL at the commit and in the working tree, at the `PNR_SIZE` and `PNR_PARAMS` of a layout form (outside CI) |
| `make netlist-test`, `make netlist-x` | the synthesized 64-symbol top level in Icarus: one top-level test, and reset from X (outside CI) |
| `make fault-campaign` | the six fault campaign modules alone (they also run in `make test`) |
| `make cdr-sweep` | closed-loop offset sweep at both signs (outside CI, about 10 minutes) |
| `make cdr-acq` | frequency acquisition on the channel and float models (outside CI) |
| `make sweep` | sequence-detector metric sweep (outside CI, about 20 minutes) |

`make test` runs its cases on all but two cores from six cores up and on
every core below, and `make mutants` runs two rows at a time from four cores
up and one row below (`TEST_JOBS` and `MUT_JOBS` override the counts). The
coverage build is compiled at `-O2`, because it runs every test case, and the
other builds at `-O1`. The cases of a configuration start as soon as its own
build is done, so the unit cases run while the top level still compiles.
Where no earlier run has left its case times, as on a clean clone, the
modules of the closed-loop testbenches start first, the one with the longest
case leading, and a case new to the recorded times starts ahead of the timed
ones. Only the inputs of `nt_top` and the nets of the test access are
writable from the testbench, and the clock runs inside the simulator, so the
Verilated model is evaluated twice per cycle. Each case line of `dv/run.py` gives the CPU time of
its simulation beside the wall time, and the summary gives the CPU time of
the whole run, the figure that compares runs on a loaded machine.

`.ci/run` installs what it uses (ccache from Debian, cocotb, NumPy, SciPy and
pytest into `build/venv`) and runs the test command above. Every simulation
build goes through ccache, so the mutant builds recompile only what a fault
changes.

## Measured results

Release 1.0 of the lane is the RTL of 159ab63, with a one-tap DFE. Main
adds the first two later features of the requirements. The first is the
two-tap loop-break DFE, with h2 adapting from reset under the DFE span rule
of the Adaptation Unit document (with h2 = 0 the DFE decides as the one-tap
DFE). The second, not yet complete, is the 212.5 Gb/s mode: the block is
320 symbols wide and carries both rates.

The R106 figures below were measured on the 320-symbol block in R106, in
the `bash .ci/run` run of f255035, whose RTL and tests are those of main,
except the rows of make targets outside CI (`make cdr-sweep` and `make
sweep`), whose revisions the Verification Plan gives. Every case passed or
failed as listed. The layout and synthesis tables say which revision each
row is of.
The 200 ppm cold start conflicts with the one-step limit of the PI code and
stays listed as a missed figure, and the known issues list the weaknesses
that remain.

The lane figures below come from the cocotb tests on the full-size `nt_top`
(`make test`, module and test named) and from the model runs named.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Latency, DFE mode, worst symbol, m = 0 and 7 | at most 16 cycles | 15 cycles, same after three resets | `test_latency::test_latency_per_symbol` |
| Latency, MLSE mode, worst symbol | at most 22 cycles | 21 cycles, same after three resets | `test_latency::test_latency_per_symbol` |
| SER, DFE mode, fixed two-tap set, 2,000,000 symbols, 25 dB channel | within 1.2x of the model with 24 FFE and two DFE taps | 1.167x (251 against 215 errors) | `test_ser::test_ser_dfe` |
| SER, DFE mode, fixed one-tap set, 2,000,000 symbols, 25 dB channel | within 1.2x of the one-tap model | 1.093x (212 against 194) | `test_ser::test_ser_dfe_one_tap` |
| SER, DFE mode, fixed two-tap set, 2,000,000 symbols, 25 dB channel with a 0.5 echo two symbols behind | within 1.2x of the two-tap model and below the one-tap model | 1.159x (219 against 189); one-tap model 1,010 | `test_ser::test_ser_echo_dfe` |
| SER, MLSE mode, fixed set, 2,000,000 symbols | within 1.2x of the model | 1.186x | `test_ser::test_ser_mlse` |
| SER, DFE mode, loops closed after a cold start from the reset set, h2 adapting, 2,000,000 symbols, 25 dB channel | within 1.2x of the model with 24 FFE and two DFE taps | missed: 0 ppm 1.46x (365 against 250 errors), +90 ppm 1.61x (349 against 217), -90 ppm 1.49x (450 against 303) | `test_ser_closed::test_ser_closed_dfe`, `_plus_90ppm`, `_minus_90ppm` |
| The same on the 25 dB channel with a 0.5 echo two symbols behind | within 1.2x of the two-tap model | missed: no link-up from the reset set | `test_ser_closed::test_ser_closed_dfe_echo` |
| SER, MLSE mode, loops closed after a cold start, the adapted set committed in MLSE mode (h2 drained first) | within 1.2x of the model | 1.163x (242 against 208 errors), h2 = 7 drained in 14,720 cycles | `test_ser_closed::test_ser_closed_mlse` |
| Largest frequency offset that locks | 200 ppm | +90 and -95 ppm | `make cdr-sweep` |
| Cold start, fast profile, lock / MSE settled / link-up (cycles from reset) | within 20,000 | 0 ppm 1,554 / 5,140 / 5,650; +50 ppm 3,602 / 7,188 / 7,698; -50 ppm 3,602 / 4,116 / 7,698; +90 ppm 4,114 / 8,212 / 8,210; -90 ppm 3,090 / 6,164 / 7,186; +/-200 ppm no lock | `test_cold_start` |
| Cold start, host SER after link-up | within 1.2x of the one-tap model | 0 ppm 0.642x, +50 0.644x, -50 0.659x, +90 0.552x, -90 0.685x; MLSE 0 ppm 1.037x, +90 0.972x | `test_cold_start` |
| PI code wrap while adapting, +90 and -90 ppm | no error or slip | 30 wraps each way, no error, no slip | `test_pi_wrap` |
| Tracking 150,000 cycles, every coefficient but c(m-1) adapting, h2 included | no loss of lock or link, no host error beyond the receiver's, window MSE in a 0.5 dB band, bounds of the test plan | 15 dB on P2 at 0 ppm, 25 dB at +90 and -90 ppm met: MSE band 0.077, 0.263 and 0.085 dB, phase within -0.78 to +0.22, -0.53 to +1.75 and -0.58 to +0.63 steps, no host or receiver error, no step reversal of any coefficient in tracking; with h1 frozen and lowered by 6 codes in tracking, c(m+2) free to step (47 to 38) with the link held | `test_tracking` |
| Fault campaign, 20 injections, one kept case and four offset runs (+/-50 and +/-90 ppm, a forced step of one FFE tap in 600 cycles, DFE and MLSE modes) | error-free PRBS within 30,000 cycles, no hang | every injection recovered; worst 25,226 cycles (forced tap step at -90 ppm; +50 ppm 22,472, -50 ppm 24,649, +90 ppm 16,277), 18,171 for a tap walked to a drawn value, 10,068 for the other kinds | `make fault-campaign` (also in `make test`) |
| Link-up with wrong host data, 12 cold starts on 15 and 20 dB channels and 3 slip cases after link-up | none | none | `test_bringup_loss`, `test_bringup_own`, `test_link_slip` |
| Fall of `o_link_up` after a slip, phase jump or frequency step in tracking | by s + 2^(n+1) + 20 cycles (148 at the test's lock window) | 63 cycles | `test_link_slip` |
| Cold start with only the bring-up write on 15, 20 and 25 dB channels, 0 and +/-90 ppm (preset ladder), lock / MSE settled / link-up (cycles from reset) | bounds of the Bring-up section from v0 (cycle 262): 25 dB 20,000; 20 dB 32,290; 15 dB 44,580 | 25 dB on P0: 0 ppm 1,554 / 2,068 / 5,650, +90 4,114 / 7,188 / 8,210, -90 3,090 / 6,164 / 7,186; 20 dB on P1: 0 ppm 2,606 / 3,092 / 6,702, +90 13,102 / 16,404 / 17,197, -90 6,958 / 10,260 / 11,054; 15 dB on P2: 0 ppm 4,938 / 7,188 / 9,034, +90 15,690 / 18,452 / 19,785, -90 9,290 / 11,284 / 13,130; one link-up each, no wrong host word, every host word equal to the model | `test_bringup_ladder` |
| Cold start on the 20 dB channel at 0 ppm for 87,040 cycles | host SER within 1.2x of the double-precision receiver | on P1, 0 host errors against 0 of the receiver | `test_bringup_ladder::test_bringup_ladder_20db_0ppm_long` |
| Cold start with the reset set on 20 and 15 dB channels, against the 20,000 cycles of the cold-start requirement | within 20,000 cycles | every case locks, settles and links up with no error; latest 15 dB +90 ppm, lock 15,690, MSE settled 18,452, link-up 19,785 | `test_bringup_loss` |
| Cold start on the 25 dB channel whose first try fails (+150 ppm step in CDR acquisition, or in STAGE0 after lock) | back in VGA on P0 by v0 + 59,398 | P1 and P2 left by fit rejections; back on P0 at 12,876 and 6,220, lock 15,206 and 8,298, link-up 19,476 and 12,392, MSE settled 20,500 and 12,308; one link-up each, no wrong host word | `test_bringup_retry` |
| Cold start with the channel's own set and VGA target on 20 and 15 dB channels, 0 and +/-90 ppm | within 20,000 cycles | lock 1,044 to 4,114, MSE settled 2,074 to 6,172, link-up 5,138 to 8,210, no error | `test_bringup_own` |
| SLICE writes under traffic, random fields and strobes, slice adaptation frozen and running | every host word and SLICE read equal to the model | 1,721 and 1,576 words (adaptation running and frozen), no mismatch | `test_slice_traffic` |
| SLICE writes, snapshot commands, freezes and a stuck slice in every cycle from a gain step to its re-centering | every host word and SLICE read equal to the model | 4 cases, no mismatch | `test_slice_recenter` |
| Host words, PI, VGA and CTLE codes and `o_link_up` with the sequencer and every loop running | every cycle equal to the closed lane model | no mismatch in any case of the modules named (the cases that fail do so on other criteria) | `test_cold_start`, `test_bringup_loss`, `test_bringup_own`, `test_bringup_ladder`, `test_tracking`, `test_link_slip`, `test_fault_campaign_a` to `f` |
| Features that meet under traffic (mode seams, random APB, resets with every loop running, restart with commit, checker seams, manual CDR and adaptation cycle by cycle) | equal to the model and the specification | 15 cases, no mismatch | `test_probe` |
| Adaptation from random sets with h2 adapting (manual adaptation), MSE against the MMSE margin, the split against the receiver where the rule fixes it | within the margin | m = 0, 3, 7 and MLSE m = 0 within it; MLSE m = 3 within the MSE margin, its split check missed (a 30 against 35.4 +/- 5.1) | `test_adapt` |
| Branch metric S and W | SER within 1.05x of the best point | S = 3, W = 8 (1.041x) | `make sweep` |
| Line and branch coverage of `rtl/` | 90 % each | 99.7 % and 98.7 % (384 test cases, f255035) | `make coverage` |
| Cover points of the test plan | every point hit | 197 of 197 (f255035), among them the 16 seed pairs of the two-tap DFE, h2 at both clamps, the drain, the six points of the DFE span rule, the rate change and its meetings, the kept PI code at a lane reset and the STAGE1 stall | `make coverage` |
| Mutants | 30, each caught, at most two waived, and the rows drawn on the two-tap change and on the DFE span rule | 37 in CI: 36 killed and M16 waived in the run of f255035 | `make mutants` |
| Simulation speed, full-size top | | 202 to 562 cycles per second per full-size case beside two layouts | `make test` log |
| CI wall time, `make ci` run by `bash .ci/run` on a clean clone | half an hour here, two hours on two cores | missed: 35.2 minutes (2,109 s) on 79a72bf beside a gate-level simulation; not measured on an unloaded machine or on two cores | `make ci` |

The R212 figures measured so far are listed below. The requirements' R212
figures that are not yet measured are listed in the known issues.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Latency, worst symbol, DFE and MLSE modes, R212 and R106 on the 320-symbol block | at most 16 and 22 cycles | 15 and 21 cycles in both rates | `test_rate_figures::test_rate_latency_r212`, `test_rate_figures::test_rate_latency_r106` |
| Fixed-set SER run in R212, 128,000 symbols, 25 dB channel at 53.125 GHz, DFE and MLSE modes | every host word equal to the R212 lane model (the 1.2x figure needs the 2,000,000-symbol run, not yet built) | DFE 19 errors, MLSE 13 errors, every host word equal to the model | `test_rate_figures::test_rate_ser_r212_dfe`, `test_rate_figures::test_rate_ser_r212_mlse` |
| Rate change in both directions under traffic, with a commit, a restore, a fallback, a preset load or a reset in every cycle of the change | host words taken before the change leave the DAC once in the old rate, the lane as after a reset in the new rate, every set in force of the rate in force | met | `test_rate`, `test_rate_faults`, proof `nt_rate_seam` |

The proofs of `make formal` run at small sizes. Each property is also a
concurrent assertion that runs in Verilator, in the unit testbench or in a
simulation of the proof harness on random stimulus (`dv/tests/unit`).

| Proof | Property | Size | Result |
|---|---|---|---|
| `nt_lbdfe_eq` | two-tap loop-break DFE equals a serial two-tap DFE on every symbol, seed pair carried across words from the last active symbol, both rates | 16 symbols, 4-symbol segments, rate free and constant out of reset | unbounded (k-induction, depth 6) |
| `nt_lbdfe_seed` | every segment seed and word seed of the select cell is the pair of true earlier decisions, both rates | 16 symbols, 4-symbol segments, free sub-chains | unbounded (k-induction, depth 4) |
| `nt_lbdfe_seed_groups` | the same with the pre-cell in groups | 28 symbols, groups of 4, 4, 4 and 2 segments | unbounded (k-induction) |
| `nt_cdr_step` | the PI code moves at most one step per cycle, both rates, through the lane reset of a rate change | 32 symbols | unbounded (abc pdr) |
| `nt_tx_words` | every host word taken reaches the DAC exactly once and in order, none taken in reset, both rates | 4 symbols | unbounded (k-induction, depth 6) |
| `nt_dec_seam` | at a detector mode change no host word is repeated or reordered, each from its own detector, and none lost away from a seam, both rates | 8 symbols | unbounded (abc pdr) |
| `nt_commit` | every commit applied exactly once and whole, a held commit one cycle late, never beside a restore or fallback, a commit during a rate change held to its end, the rate change's bank load above every other row | full bank | unbounded (k-induction, depth 8) |
| `nt_rate_seam` | across rate changes every host word taken before a change leaves the DAC exactly once and in order in the old rate, and none is taken during a change | 4 symbols, `nt_tx` with the rate controller | unbounded (k-induction, depth 10) |
| `nt_seq_progress` | every waiting state left within its timeout, RESET within its drain, TRACK on a loss of signal | timeout fields 0 or 1 | unbounded (k-induction, depth 4) |

Synthesis results are Yosys with ABC on the ASAP7 RVT slow-corner libraries
and OpenSTA at 3011.8 ps before placement (`make synth UNIT=<unit>`, method
and constraints in the Implementation document), with `i_rst_n` timed as an
input like the others. The units below were synthesized whole at their full
size of 320 symbols from the RTL of 59140bb, which is that of main, and
`nt_lbdfe` split into its modules from 6352943, whose `nt_lbdfe` RTL is that
of main. `nt_rxfe`, `nt_ffe`, `nt_mlse` and the linked top level have not
been synthesized whole at 320 symbols (known issues), and the Implementation
document gives the 160-symbol figures of the one-rate block.

| Unit | Run | Cells | Area (um2) | Worst setup slack | From `i_rst_n` |
|---|---|---|---|---|---|
| `nt_seq` | full | 1,632 | 224 | +1,695.3 ps | +2,404.2 ps |
| `nt_regs` | full | 11,230 | 1,504 | +1,902.8 ps | +1,930.4 ps |
| `nt_dec` | full | 7,013 | 928 | +2,057.3 ps | +2,547.3 ps |
| `nt_cdr` | full | 8,764 | 1,135 | +1,334.9 ps | +2,455.8 ps |
| `nt_tx` | full | 101,221 | 11,558 | +330.2 ps | +2,060.4 ps |
| `nt_mon` | full | 123,130 | 17,086 | +707.6 ps | +2,184.7 ps |
| `nt_adapt` | full | 127,087 | 17,063 | +330.8 ps | +2,244.3 ps |
| `nt_lbdfe` | full, split into its modules | 856,431 | 105,057 | +803.2 ps | not timed |
| `nt_top` | own logic | 2,434 | 212 | +2,261.5 ps | +2,261.5 ps |

The lane reset of a rate change, from `restart_r` in `nt_regs` through the
top level's own logic to the flops of every unit, has at least +2,174.4 ps
into a unit at full size (worst into `nt_mon`) and +2,004.9 ps to
`o_tx_ready`, the worst of all (`make synth-reset`). It links the full-size
netlists of `nt_regs`, the top level's own logic, `nt_seq`, `nt_adapt`,
`nt_tx`, `nt_dec`, `nt_cdr` and `nt_mon` with the reset cones of `nt_rxfe`,
`nt_ffe`, `nt_lbdfe` and `nt_mlse` at 320 symbols (`make synth UNIT=<unit>
CONE=i_rst_n`, method in the Implementation document), all made from the
RTL of 59140bb.

Layout results are the stock OpenROAD flow at the slow (WC) and fast (BC)
corners at 3011.8 ps (`make pnr`, figures by `make pnr-report`), from one
configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/constraint.sdc`). Units past about 40,000 cells are laid out in a
reduced form that keeps every stage and both rates (`PNR_UNITS` in the
Makefile): `nt_adapt`, `nt_mon` and `nt_tx` at 32 symbols, `nt_lbdfe` at 12
symbols in two segments of 6, `nt_rxfe` at 20 symbols in 2 slices (five
samples per slice in R106 and ten in R212), `nt_mlse` as 4 symbols in blocks
of 2 and `nt_ffe` as one 4-symbol phase group. The constraints are those of
the Implementation document (section Constraints): port maximums of 600 ps,
an input minimum of +106.8 ps and an output minimum of -146.0 ps modelled on
the flop of a neighbouring unit, a BUFx2 driving cell and a 2 fF load, and
the reset timed as a data input. The last two columns give the worst hold
slack of the ports against each corner's own neighbour figures
(`syn/pnr/corners.tcl`). The RTL column gives the commit each unit was laid
out from. The RTL of every unit at its commit is
that of main, except `nt_tx` of ece4469, which `make eqy UNIT=nt_tx
REV=ece4469 PNR_SIZE=32` proves equivalent to main at the form, and
`nt_adapt` of 59140bb, whose files differ from main in two comments only.
Every row meets the targets.

| Unit | Word | RTL | Routed nets | DRC | WC setup | WC hold | BC setup | BC hold | Cells | Port hold WC in / out | Port hold BC in / out |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `nt_regs` | full | b5c6fba | 27,917 of 27,917 | 0 | +850.8 ps | +44.8 ps | +1,341.2 ps | +2.7 ps | 24,230 | +146.2 / +135.0 ps | +54.4 / +73.9 ps |
| `nt_seq` | full | 2a3151e | 2,359 of 2,359 | 0 | +1,574.7 ps | +23.3 ps | +1,674.8 ps | +10.3 ps | 2,417 | +124.7 / +183.1 ps | +56.4 / +81.5 ps |
| `nt_adapt` | 32 | 59140bb | 50,492 of 50,492 | 0 | +458.5 ps | +50.0 ps | +1,532.3 ps | +20.4 ps | 51,475 | +195.7 / +193.5 ps | +76.9 / +91.6 ps |
| `nt_rxfe` | 20, 2 slices | 59140bb | 33,663 of 33,663 | 0 | +1,100.9 ps | +54.4 ps | +1,902.8 ps | +8.3 ps | 34,276 | +170.5 / +144.7 ps | +63.6 / +79.5 ps |
| `nt_dec` | full | ece4469 | 12,536 of 12,536 | 0 | +1,312.4 ps | +51.6 ps | +1,528.3 ps | +2.4 ps | 11,745 | +153.0 / +153.8 ps | +64.4 / +73.6 ps |
| `nt_cdr` | full | 21a4b8f | 13,229 of 13,229 | 0 | +1,167.0 ps | +49.7 ps | +1,831.1 ps | +4.7 ps | 12,965 | +151.1 / +144.9 ps | +59.1 / +75.9 ps |
| `nt_mon` | 32 | b5c6fba | 36,990 of 36,990 | 0 | +393.7 ps | +68.1 ps | +1,130.9 ps | +16.3 ps | 37,754 | +200.0 / +156.7 ps | +72.9 / +87.5 ps |
| `nt_tx` | 32 | ece4469 | 13,469 of 13,469 | 0 | +1,439.4 ps | +43.1 ps | +1,679.4 ps | +1.7 ps | 14,058 | +144.5 / +148.7 ps | +53.6 / +72.9 ps |
| `nt_lbdfe` | 12, two segments of 6 | 59140bb | 45,650 of 45,650 | 0 | +412.0 ps | +46.4 ps | +1,488.8 ps | +16.9 ps | 47,588 | +239.1 / +187.9 ps | +91.7 / +107.6 ps |
| `nt_mlse` | 4, blocks of 2 | ece4469 | 27,195 of 27,195 | 0 | +836.5 ps | +50.8 ps | +1,675.3 ps | +4.5 ps | 28,365 | +187.7 / +140.9 ps | +67.5 / +75.7 ps |
| `nt_ffe` | 4, one phase group | 59140bb | 36,670 of 36,670 | 0 | +1,619.1 ps | +53.0 ps | +2,035.0 ps | +19.1 ps | 38,695 | +276.0 / +195.1 ps | +105.1 / +111.7 ps |

The synthesized 64-symbol top level of 59140bb, whose RTL is that of main
(1,246,231 cells, 167,421 um2, +463.3 ps before placement, synthesized one
module at a time in 26.4 minutes with at most 2.2 GB per run, `make
netlist`), passes `test_random_ffe::test_random_ffe_small_signals` in Icarus
(`make netlist-test`, 99 minutes) and, started from X, leaves reset with
every control output known (`make netlist-x`, 18.0 minutes). Both run in
R106 (known issues).

`bash .ci/run` on a clean clone of 79a72bf with an empty HOME on this 8-core
machine took 2,109 s beside a gate-level simulation: lint 28 s, elab 787 s,
formal 376 s, the 384 test cases 1,781 s and the mutants 2,099 s, side by
side, each step's wall time in `build/ci-times.txt`. The full-size top
simulated 3,132,331 cycles in 6,478 s of CPU time and the 64-symbol top
444,926 cycles in 461 s. Every test case passed or failed as listed, the
coverage report gave 99.7 % of lines, 98.7 % of branches and 197 of 197
cover points, and of the 37 mutants 36 were killed and M16 is waived. The
RTL and tests of f255035, whose run the measured results above are read
from, differ from those of 79a72bf only in comments and in the top-level
testbench's check of a host word that is not valid, and the cycle counts of
the two runs are equal.

## Known issues

The list below holds every failing test, missed target, cover point not hit
and feature not complete, one line each with its reason. Tests named at the
head of an item in the form `module::test` run in CI and do not fail it, and
cover points in the form cover:NAME are reported as known.

Failing tests:

- `test_cdr_loop::test_lock_plus_200ppm`, `test_cdr_loop::test_lock_minus_200ppm`,
  `test_cold_start::test_cold_start_plus_200ppm` and
  `test_cold_start::test_cold_start_minus_200ppm`: the one-step-per-cycle
  limit of the PI code caps tracking at 97.7 ppm, below the 200 ppm of the
  cold-start requirement. The two requirements conflict, and the one-step
  limit is kept until the customer rules. The integrator reaches its
  +/-200 ppm values (the unit test test_integrator_200ppm passes).
- `test_ser_closed::test_ser_closed_dfe`,
  `test_ser_closed::test_ser_closed_dfe_plus_90ppm` and
  `test_ser_closed::test_ser_closed_dfe_minus_90ppm`: after a cold start from
  the reset set with h2 adapting, the host SER is 1.46, 1.61 and 1.49 times
  that of the receiver with 24 FFE taps and two DFE taps, against 1.2. The
  one-tap reset set is close to a stationary point of the two-tap loops, and
  the transfer of the DFE span rule moves the second post-cursor from the FFE
  to h2 at one LSB per window (c(m+3) from -57 to about -36 by the start of
  the count and -24 by its end, h2 to 7 and 11). In the closed lane model
  even a set limited only by that rate stays about 0.17 dB short of the
  two-tap optimum at the start of the count (1.4 to 1.5 times), and a set
  started at the two-tap split holds 1.14 to 1.29 times.  Against the one-tap receiver
  the cold starts are at 0.55 to 0.69 times (`test_cold_start`).
- `test_ser_closed::test_ser_closed_dfe_echo`: on the 25 dB channel with a
  0.5 echo two symbols behind, the reset set leaves an SNR of about 4.9 dB,
  so the eye stays closed, the CDR never locks, the preset search walks its
  ladder and the lane never links up.  Such a channel needs a preset of its own class, which the ladder
  does not have; with a committed two-tap set the lane runs within 1.2 times
  (`test_ser::test_ser_echo_dfe`).
- `test_mode_switch::test_mode_switch_h2_drain` and
  `test_mode_switch::test_mode_switch_h2_frozen`: on the echo channel a live
  set adapted in DFE mode with h2 = 22 (18 in the frozen case, drained once
  the freeze is released) is committed in MLSE mode. On this channel the
  transfer of the DFE span rule has moved c(m+3) toward zero before the
  commit, and the drain, which waits for c(m+3) at most one window per LSB of
  h2, outpaces it: the link falls at h2 = 1 (h2 = 12 in the frozen case) and
  the lane rolls back. Every cycle equals the closed lane
  model. On the reference channel the same switch passes
  (`test_ser_closed::test_ser_closed_mlse`).
- `test_adapt::test_adapt_converge_mlse`: with h2 adapting, the MSE is within
  the margin but a ends at 30 against the MMSE target 35.4 +/- 5.1. In MLSE
  mode the DFE span rule does not act, and h1 and h2 adapt on the decimated
  subset; every step of h2 restarts the window, so a gets fewer full
  windows.
- `test_cdr::test_random_slips_r212`: the unit case's own stimulus goal of at
  least 10 slip steps each way is not reached in R212 (5 up, 16 down); every
  cycle equals the testbench's reference. The goal is fragile in both rates:
  on four other seeds it also fails in R106.
- `test_cdr::test_acquisition_handover_r212`: the case's slip stimulus in R212
  is the R106 vote curve doubled, whose peak block balance of 100 stays under
  the R212 unlock threshold of 4 x `BAL_UNLOCK` (128) with the eye test off,
  so the slip does not take the lock away. The R212 balance thresholds are
  four times those of R106 because the balance of a locked loop grows with
  the active count and with the UI share of one PI step (design review,
  DR-56). The same holds on the channel model's R212 lobes (+83.5 and -122.7
  per word), so in R212 a slip takes the lock away through the eye and
  movement tests, not the balance test.

Missed targets and open items:

- The 212.5 Gb/s mode is not complete. Built and run: every unit, the rate
  change and the registers in both rates, the models, the R212 reset set and
  preset ladder, the rate-change tests, and in R212 the latency and a
  fixed-set SER smoke run. Not yet measured in R212: the 2,000,000-symbol SER
  against the double-precision model in DFE and MLSE modes with fixed sets
  and closed loops, the cold start at 0 and +/-90 ppm, the fault campaign,
  the preset ladder on the three classes and the CDR sweep. New mutant rows
  on the changed lines are not drawn yet (M32 and M38 left the table, their
  lines gone).
- The R212 fit check of the preset search is weak. With the window of five
  codes below and seven above, P0 on the 20 dB class settles 5.4 codes below
  its code and P1 on the 25 dB class 6.3 above, both inside, and the windows
  leave a gap at 38.4 to 39.1 LSB. No single window rejects every neighbour
  and tiles the magnitude axis. Per-preset windows (P0 3/7, P1 7/3, P2 5/10)
  would, with margins of 1.9 to 5.5 codes, in the closed lane model; the
  model's checks of this are strict expected failures
  (`test_ref_ladder.py`).
- In R212 the largest window balance of a locked loop is 57 to 59 on the
  15 dB class at 0 ppm against the lock limit of 64 (4 x `BAL_LOCK`), a thin
  margin (closed lane model).
- Full-size synthesis of the 320-symbol block: only the units of the
  synthesis table. `nt_rxfe`, `nt_ffe`, `nt_mlse` and the linked top level
  (`make synth-link`) have not been synthesized whole at 320 symbols, so no
  run times the paths between units at full size, and `nt_rxfe`, `nt_ffe`,
  `nt_lbdfe` and `nt_mlse` are timed at 320 only as their reset cones. At
  160 symbols the one-rate block was synthesized whole, unit by unit and
  linked (Implementation document).
- Neither gate-level check exercises R212, the upper half of the word or a
  rate change: both run in R106, the rate after reset, and a netlist
  simulation runs at about 0.06 cycles per second.
- In the linked lane reset design the block reset reaches the rate input of
  `nt_adapt` through the rate gate of the top level's own logic with
  +227.7 ps before placement, below the 300 ps under which a unit is
  pipelined, most of it a chain of 18 buffers that ABC builds on the rate
  fanout (`make synth-reset`).
- The output minimum of the layout constraints (-146.0 ps) assumes a
  neighbouring unit whose flops are clocked no later than those of the
  routed `nt_seq` tree, which holds where the clock ports of the units are
  balanced for equal insertion at the flops. The deeper trees of the larger
  forms reach 277.8 ps at WC (`nt_lbdfe`), and with the figure of the
  32-symbol `nt_mon` tree (-328.1 ps) the stock hold repair of `nt_seq`
  stops at its buffer limit with -137.5 ps left.
- In R106 the upper half of the FFE, DFE and sequence detector keeps
  switching on the zero upper half of the corrected word, with no clock or
  data gating.

- CI time: the half hour is not shown on this machine. The run of 79a72bf
  took 35.2 minutes beside a gate-level simulation (Measured results), and
  no run was made on an unloaded machine or on two cores. An estimate from
  the CPU time of the present tests (about 7,000 s) and mutants puts a
  two-core run near 100 minutes, inside the two hours with little margin.
- The pair and reversal parts of the DFE span rule act only while the link
  is up. Manual adaptation (sequencer idle, stage 2) keeps the plain tracking
  gear, so there h1 and the FFE tap on the first post-cursor can still step
  on one window and toggle, as in release 1.0. With the parts acting in
  manual adaptation, a set adapted from a random start climbs away from the
  optimum (design review, DR-49).
- A recorded direction of the reversal part lasts until the link falls or a
  bank request. A coefficient whose last step was up is then held on every
  later window whose sum lies between -4D and -D, so after a short excursion
  (a VGA step, say) it can rest up to that band away from its optimum. No
  tracking case drives such an excursion.
- The span taps of the rule are c(m+2) and c(m+3), because in the reset set
  and the presets the main-cursor sample lies one UI after the pulse peak.
  On a host set whose largest tap is c(m) the rule acts on the second and
  third post-cursor taps, which only slows them.
- A 25 dB lane whose first CDR try fails is loaded with P1 and P2, which the
  fit check rejects, and the specification bounds its return to VGA on P0 by
  v0 + 59,398 cycles only, so in the worst case it misses the 20,000 cycles
  of the cold-start target, and lock, MSE settling and link-up after the
  return are measured and not checked. The figures of `test_bringup_retry` are in
  Measured results. A second try for a preset that passes the fit check would repeat
  a CDR timeout at +90 ppm and bring the 20 and 15 dB lanes to lock past
  20,000 cycles (nt_seq Start-up and Recovery document, section Fit
  check and second try).
- At +90 ppm the open loop keeps the VGA code of a preset ahead of the class
  inside its fit window (P0 on the 20 dB channel, P1 on the 15 dB channel),
  so that preset leaves only by its CDR timeout. This is inside the class
  bounds but leaves the least margin: the 15 dB lane at +90 ppm links up at
  19,785 cycles against the 20,000 that `test_bringup_loss` applies.
- The table of VGA codes in the specification's Fit check section uses one
  mean magnitude per class for every preset, but P2 runs at another CTLE
  code, so each preset sees a different magnitude. The codes that the bench
  predicts differ from the table by up to 5 codes (25 dB on P2: 54.1 against
  59), and the stated ranges of 21.5 to 55.4 LSB mix the two CTLE codes. The
  preset each bench channel comes up on is the one the bench predicts.
- MSE settling is measured against the mean of the last eight windows of the
  run, so the settle cycle of a case depends on its run length. In tracking
  the window MSE still drifts slowly: in the 87,040-cycle run of the 20 dB
  lane it goes from 183 in the first window after lock to 175.75 at the end,
  inside the 0.5 dB band.
- The `nt_rxfe` layout form has 2 slices, so the full-length sum of the
  slice gain deviations (32 slices) is timed before placement only. It is now
  registered before re-centering: +1,243.7 ps into the registered mean and
  +1,642.3 ps from it to the gains at full size (`make synth UNIT=nt_rxfe`).
- `nt_mon` has a path from the `i_pattern` input to the `o_lol` output with no
  flop (+393.7 ps at 32 symbols after layout with both port delays).
- Lock range +90 and -95 ppm (`make cdr-sweep`); +95 ppm held before lock
  also needed an open eye.
- The eye threshold of the lock detector is an absolute 40 LSB. Sets scaled
  like the reset set have a level spacing of 153 to 178 LSB on the 15 to 25 dB
  channels once `ADAPT_CTRL.VGA_TARGET` matches the set, but a committed set
  with a very different spacing changes how strict the eye test is.
- The live bank takes forced and faulty steps while the adaptation is off,
  so a step fault that outlasts a restore leaves the lane in CDR acquisition
  on the moved set, with the eye closed, the window MSE under its limit and
  the tap inside its clamps. Such a lane returns only through the stall of
  STAGE1 (nt_seq Start-up and Recovery document, section Stage stall),
  and its recovery is the worst of the campaign (Measured results), 4,774
  cycles inside the 30,000-cycle bound. The campaign
  draws four such runs, one tap each, so other taps and streams at an offset
  are not measured and may come closer to the bound.
- The stall of STAGE1 restores a set whose eye is still closed at its stall
  limit while its window MSE falls by less than an eighth per window, even
  where the eye would have opened before the stage timeout. No cold-start,
  bring-up, retry, loss, link-slip or tracking case at full size stalls.
- The divergence guard of `nt_adapt` is armed only by a window MSE at or
  below `GUARD.MSE_LIMIT`, so after a restore into a set whose MSE stays
  above the limit it never fires, and the stall or the timeout of STAGE1
  ends the try.
- The `nt_seq_progress` proof runs with timeout fields of 0 and 1, at which
  the STAGE1 timeout comes at or before the smallest stall limit, so no proof
  covers a stall; `a_stall_closed` and the sequencer model do.
- On the 64-symbol top the -50 and -90 ppm cold starts in DFE mode stall in
  STAGE1, load P1 and P2 and return to P0. They miss the 20,000-cycle lock on
  that top with or without the stall, and no full-size cold start stalls
  (`test_cold_start`).
- `nt_mlse` is synthesized split, so logic is not optimized across its module
  boundaries. ABC buffers large fanouts as chains (twelve buffers on the
  worst `nt_ffe` path), which placement must rebuild as trees.
- The full-size top simulates at a few hundred cycles per second per test
  case (Measured results), so closed-loop runs take minutes (a 150,000-cycle
  tracking case about 700 s beside two layouts). A sampled profile of a tracking case puts 42 % in the
  Verilated model, 27 % in the closed lane model, 14 % in the ADC model and
  about 17 % in the bench and cocotb. Verilator threads are not used, because
  CI runs one simulation per core.
- Two meetings of the specification (a promote and a capture in one cycle,
  a fallback with a capture or promote) arise only when commands are forced
  from outside, because the sequencer issues one command per cycle; they are
  tested that way.
