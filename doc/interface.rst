.. ============================================================================
.. interface.rst : lane interface specification
.. ============================================================================

======================================
Nitre-DSP Lane Interface Specification
======================================

.. sectnum::

Design
======

Nitre-DSP (``nt_top``) is the digital signal processor of one PAM4 SerDes lane
at 106.25 Gb/s (rate R106, 53.125 GBd) or 212.5 Gb/s (rate R212, 106.25 GBd).
It runs on one clock of 332.03 MHz (3011.8 ps), the recovered line clock
divided by 160 in R106 and by 320 in R212, and moves one word of 320 symbol
positions per cycle in each direction. In R106 the lower 160 positions of
every word are active, and in R212 all 320 (section `Line rate`_). The rate is
a register field, and the block is built once for both rates. No datapath
stage stalls, so every pipeline depth is fixed and the latency from any input
port to any output port is the same after every reset in either rate.

The receive path is a straight pipeline. ADC words enter ``nt_rxfe``, which
corrects each slice and feeds ``nt_ffe``. The FFE output goes to both detectors,
``nt_lbdfe`` and ``nt_mlse``. The detector mode selects which decisions reach
``nt_dec`` and the host. The loop-break DFE always runs, because its decisions
and error samples drive ``nt_cdr``, ``nt_adapt`` and ``nt_mon`` in both modes.
``nt_seq`` steps the lane through start-up and recovery, and ``nt_regs`` holds
the configuration, the coefficient banks, the status and the rate in force.

The transmit path is ``nt_tx``. Host bits or PRBS are Gray mapped, optionally
precoded, shaped by a 4-tap FIR and sent as DAC codes. A near-end loopback
returns the DAC word to the receive input.

The block is built from the units below. Latency is counted in cycles from the
unit's input port to its output port.

.. table:: Units

   ============  ==============================================================  =========
   Unit          Function                                                        Latency
   ============  ==============================================================  =========
   ``nt_rxfe``   input register, loopback mux, slice correction, saturation      3
                 counter, signal detect, slice adaptation
   ``nt_ffe``    24-tap FFE, same taps on all 320 phases                         6
   ``nt_lbdfe``  two-tap loop-break DFE, error samples                           4 (errors 5)
   ``nt_mlse``   four-state Viterbi for a 1+aD target, block-parallel            9
   ``nt_dec``    detector select, polarity, 1/(1+D) decode, Gray demap           1
   ``nt_tx``     source mux, PRBS, Gray map, precoder, FIR                       3
   ``nt_cdr``    Mueller-Muller votes, loop filter, PI code, lock detector       3 to PI code
   ``nt_adapt``  live coefficient set, SS-LMS, freeze masks, divergence guard    --
   ``nt_seq``    start-up and recovery sequencer, snapshots, profiles            --
   ``nt_mon``    PRBS checker, burst histogram, MSE and SNR, eye scanner         --
   ``nt_regs``   APB4 slave, register map, coefficient banks, interrupt, rate    --
                 in force and rate change
   ============  ==============================================================  =========

Sizes are module parameters with the full-size defaults of the table below.
Reduced configurations are legal where the word is a multiple of twice the DFE
segment, twice the MLSE block and twice the slice count, so that both rates
are legal in every build. The requirements' targets are measured at full size.

.. table:: Size parameters

   ===========  =======  ==================================
   Parameter    Default  Meaning
   ===========  =======  ==================================
   ``N_SYM``    320      symbol positions per word
   ``N_SLICE``  32       ADC slices
   ``SEG``      8        DFE loop segment length
   ``BLK``      16       MLSE block length and overlap
   ===========  =======  ==================================

The FFE has 24 taps and the detectors have four levels in every configuration.


Clock and reset
===============

``i_clk`` is the only clock. ``i_rst_n`` is a synchronous, active-low reset that
acts on the whole block. It is the only reset, so the requirement on the reset
of one clock domain alone is met by this one reset. While ``i_rst_n`` is low:

- every control register, pipeline valid bit, loop state, counter and register
  field takes the reset value given in this document;
- ``o_tx_ready`` and ``o_pready`` are low, so no transfer is accepted;
- ``o_rx_valid``, ``o_link_up`` and ``o_irq`` are low.

These five outputs are gated by ``i_rst_n``, so they are low from the first
cycle with ``i_rst_n`` low. Every other output takes its reset value at the
first rising edge with ``i_rst_n`` low. An APB access phase presented while
``i_rst_n`` is low is abandoned. If the requester still presents it in the
first cycle after reset, it completes there with ``o_pslverr`` high,
``o_prdata`` zero and no write. A setup phase in the last reset cycle is
followed by a normal access phase, which sees the register values after reset.

Reset ends at the first rising edge of ``i_clk`` at which ``i_rst_n`` is high.
The ADC word presented in the cycle before that edge is the first valid receive
word. ``o_tx_ready`` and ``o_pready`` are high from the cycle after that edge,
so the first host word is taken, and an APB access can complete, in that
cycle. In the cycle before that edge, with ``i_rst_n`` already high, every
output still holds its reset value. The transmit valid bit is one from the
first cycle with ``o_tx_ready`` high. Datapath registers
without a reset (sample and coefficient pipelines) never reach a loop state or
an output while their valid bit is low, so their start-up value does not matter.

A reset sets the rate in force to R106 and ends a rate change in progress.
A rate change (section `Rate change`_) resets every unit but ``nt_regs`` for
one cycle, the lane reset, and the lane then leaves it as it leaves a reset,
with the registers, the shadow bank and the phase of the clock recovery loop
kept.

The sequencer restart (``CMD.SEQ_RESTART``) is not a reset. It returns
``nt_seq`` to its first state and leaves the datapath, the registers and the
coefficient banks as they are.


Ports
=====

Words are packed with element 0 in the least significant bits. Sample 0 of a
word is the oldest in time, and sample i comes from ADC slice i mod 32. In R106
only the lower half of every word is active: the upper half of ``i_adc_data``
and ``i_tx_data`` is ignored, and the upper half of ``o_dac_data`` and
``o_rx_data`` is zero. Every port is synchronous to ``i_clk``. The ports are
listed below at full size.

.. table:: Top-level ports

   ================  ===  =====  =========  ====================================================
   Name              Dir  Width  Reset      Description
   ================  ===  =====  =========  ====================================================
   ``i_clk``         in   1      --         DSP clock, 332.03 MHz
   ``i_rst_n``       in   1      --         synchronous reset, active low
   ``i_adc_data``    in   2560   --         320 samples, signed 8-bit, sample i in [8i+7:8i]
   ``o_dac_data``    out  2240   0          320 DAC codes, signed 7-bit, code i in [7i+6:7i]
   ``o_pi_code``     out  7      0          interpolator code, modulo 128 (section `Line rate`_)
   ``o_vga_code``    out  6      32         VGA code of the live set
   ``o_ctle_code``   out  4      8          CTLE code of the live set
   ``o_rate``        out  1      0          rate in force, 0 R106, 1 R212
   ``i_tx_data``     in   640    --         host transmit bits, symbol i in [2i+1:2i]
   ``i_tx_valid``    in   1      --         host transmit word valid
   ``o_tx_ready``    out  1      0          transmit word accepted when valid and ready
   ``o_rx_data``     out  640    --         host receive bits, symbol i in [2i+1:2i]
   ``o_rx_valid``    out  1      0          host receive word valid
   ``o_link_up``     out  1      0          sequencer is in tracking
   ``i_psel``        in   1      --         APB4 select
   ``i_penable``     in   1      --         APB4 enable
   ``i_pwrite``      in   1      --         APB4 write
   ``i_paddr``       in   12     --         APB4 byte address
   ``i_pwdata``      in   32     --         APB4 write data
   ``i_pstrb``       in   4      --         APB4 write strobes
   ``i_pprot``       in   3      --         APB4 protection, accepted and ignored
   ``o_prdata``      out  32     0          APB4 read data
   ``o_pready``      out  1      0          APB4 ready
   ``o_pslverr``     out  1      0          APB4 error response
   ``o_irq``         out  1      0          interrupt, level, active high
   ================  ===  =====  =========  ====================================================

Host transmit
-------------

``o_tx_ready`` is high in every cycle after reset except during a rate change
(section `Rate change`_). A word is taken when ``i_tx_valid`` and
``o_tx_ready`` are both high. When the host source is
selected and no word is offered in a cycle, the transmitter sends a word of zero
bits in its place, adds one to ``TX_UNDERRUN_CNT`` at the end of that cycle
and sets ``INT_STATUS.TX_UNDERRUN`` at the end of the next cycle. With a PRBS or zero source selected, offered words
are taken and discarded.

Host receive
------------

``o_rx_valid`` is the word valid bit at the output of ``nt_dec``. It is low
after reset until the first word that entered ``nt_rxfe`` after reset reaches
the host port, low for the seam cycles of a detector mode change (section
`Detector mode change`_) and low after a rate change until the first word of
the new rate reaches the host port. ``o_rx_data`` is not defined while
``o_rx_valid`` is low.

APB4
----

The register port is an APB4 slave with a 12-bit byte address and 32-bit
registers on word addresses. The slave has no wait states outside the lane
reset of a rate change. ``o_pready`` is high in every access phase after
reset except in the lane reset cycle, so every other access takes two
cycles. Read data
is captured at the end of the setup phase and driven in the access phase.
Writes take effect at the end of the access phase and honour ``i_pstrb`` per
byte lane. ``i_pprot`` is ignored.

``o_pslverr`` is high in the access phase, and the access has no effect, for:

- an address with no register (including ``i_paddr[1:0]`` not zero);
- a write to a read-only register.

Reads have no side effects. Write-only command bits read as zero. A read
returns the register value held in its setup cycle, so a status that a unit
registers shows there one cycle after the unit's own output changes. A command
bit is a one-cycle pulse in the access phase of its write. An access whose
setup phase is in the last reset cycle completes in the first cycle after reset
with the reset values. ``o_prdata`` and ``o_pslverr`` are zero outside access
phases. A write with no strobe to a register that can be written (RW, WO or
W1C) changes nothing and gives no error.

Interrupt
---------

``o_irq`` is high while any bit of ``INT_STATUS`` is set with its enable bit set
in ``INT_ENABLE``. It is registered, so it follows the status by one cycle.


Line rate
=========

The rate in force selects the active symbols of every word, as listed below.
It is a register of ``nt_regs``, reset to R106, shown in ``STATUS.RATE`` and
on ``o_rate``, and changed only through ``CTRL.RATE`` by a rate change
(section `Rate change`_).

.. table:: Rates

   ====  =========  ===========  ==========  ==============  ===============  ===========
   Rate  CTRL.RATE  Line rate    Baud rate   Active symbols  Active count A   Host bits
   ====  =========  ===========  ==========  ==============  ===============  ===========
   R106  0          106.25 Gb/s  53.125 GBd  0 to 159        160              0 to 319
   R212  1          212.5 Gb/s   106.25 GBd  0 to 319        320              0 to 639
   ====  =========  ===========  ==========  ==============  ===============  ===========

In R212 the lane behaves exactly as the same design with a word of N_SYM
symbols, all active. In R106 it behaves exactly as the design with a word of
N_SYM/2 symbols placed on the lower half of every word. Inputs above the
active half have no effect on any state or output, and the outputs
``o_dac_data`` and ``o_rx_data`` are zero above it. The rules below are the
only other differences between the rates:

- every value carried from one word into the next is taken from the last
  active symbol, A - 1;
- every count of symbols, hits or errors counts active symbols only;
- every threshold, dead zone or limit compared with a sum over the symbols of
  a word or of a window of words, and every term counted once per word that
  enters such a sum, is doubled in R212 against the same register value,
  except the balance thresholds of the lock detector, which are four times
  larger (section `Lock detector`_);
- every mean per symbol (MSE, SNR) has the same scale in both rates;
- timeouts and windows counted in cycles or words are the same in both rates;
- the reset set and the preset ladder (section `Presets`_), the CDR loop gains
  (``PROF_CDR212[p]`` in R212) and the fit window of the preset search are
  given per rate.

The unit documents state how these rules apply to each sum.

PHY requirements
----------------

The PHY runs its ADC, DAC and interpolator at the rate that ``o_rate`` shows.
The ADC word and the DAC word of a cycle belong to the rate that ``o_rate``
shows in that cycle. In R212 the 32-slice ADC runs at twice its R106 sample
rate, and sample i of a word still comes from slice i mod 32.

The interpolator step is a fixed time, 1/64 of the 53.125 GBd UI (0.294 ps),
in both rates. ``o_pi_code`` therefore counts 64 steps per UI in R106 and 32
steps per UI in R212, and wraps every 2 UI in R106 and every 4 UI in R212.
The code moves at most one step per cycle in both rates and across a rate
change (section `Rate change`_). One step per cycle tracks a frequency offset
of up to 97.7 ppm in either rate. A PHY that kept 64 steps
per UI in R212 would halve this to 48.8 ppm. The ADC model of the testbench
applies a delay of code/64 UI in R106 and code/32 UI in R212.

Rate change
-----------

A rate change is a restart of the lane in the new rate, never a seamless
switch. Let s be a cycle in which ``CTRL.RATE`` differs from the rate in
force and no change is in progress, or s is the last cycle of a change. The
change then runs from cycle s + 1 to cycle s + 5 in two phases, DRAIN and
RESTART. For a ``CTRL`` write that changes ``CTRL.RATE`` with its access phase
in cycle w, s is w + 1. DRAIN lasts ``TX_LATENCY`` = 3 cycles, the depth of
``nt_tx`` from a host word taken to its DAC word, so that every host word
taken up to cycle s leaves ``o_dac_data`` whole in the old rate. RESTART lasts
2 cycles. In its first cycle, the lane reset, every unit but ``nt_regs`` is in
a synchronous reset, and its second cycle is the cycle in which that reset
ends (section `Clock and reset`_). The cycles of a change are listed below.

.. table:: Rate change (CTRL.RATE differs from the rate in force in cycle s)

   =====  ===========  ==========================================================================
   Cycle  Phase        Ports and state
   =====  ===========  ==========================================================================
   s      --           the last cycle in which a host word can be taken
   s + 1  DRAIN        ``o_tx_ready`` low, ``STATUS.RATE_CHANGE`` high
   s + 2  DRAIN        as s + 1
   s + 3  DRAIN        the host word taken in cycle s on ``o_dac_data``; at the end of the cycle
                       the rate in force takes ``CTRL.RATE`` as it stands in this cycle
   s + 4  RESTART      lane reset: ``o_rate`` and ``STATUS.RATE`` show the new rate;
                       ``o_dac_data`` zero; ``o_tx_ready``, ``o_rx_valid``, ``o_link_up``
                       and ``o_pready`` low; at the end of the cycle every unit but ``nt_regs``
                       takes its reset values, except the CDR phase, which is kept, and the
                       banks load as listed below
   s + 5  RESTART      the ADC word presented in this cycle is the first valid receive word of
                       the new rate; every unit output but ``o_pi_code`` holds its reset value
                       in the new rate, and ``o_pi_code`` equals its value of s + 4;
                       ``o_tx_ready``, ``o_rx_valid`` and ``o_link_up`` low
   s + 6  --           ``o_tx_ready`` high, ``STATUS.RATE_CHANGE`` low; a held commit is applied
   =====  ===========  ==========================================================================

The rate in force takes ``CTRL.RATE`` as it stands in cycle s + 3, even if
that equals the old rate, in which case the lane restarts in its own rate.
A ``CTRL`` write with its access phase in cycle s + 3 that leaves
``CTRL.RATE`` different from the new rate in force makes s + 5 the cycle s of
the next change, which therefore follows at once with ``o_tx_ready`` low
throughout. An access phase in cycle s + 4 completes in s + 5, so a write
there makes s + 6 the cycle s of the next change. A block reset
(``i_rst_n`` low) in any cycle of a change ends it, and every register takes
its reset value, with the rate in force R106.

After RESTART the lane is as after a reset in the new rate, with the
registers and the shadow bank kept:

- the committed, live and last-good banks hold the reset set of the new rate
  from the end of cycle s + 4, the candidate is discarded, the preset flag is
  set and the preset index i is 0, so the preset search starts again from P0
  of the new rate's ladder, and ``o_vga_code`` and ``o_ctle_code`` show the
  codes of that reset set from cycle s + 5;
- the slice offsets and gains, the frequency integrator and their candidate
  and last-good copies, the detector and
  decoder carries, the PRBS generator and checker, the monitors and every
  pipeline valid bit take their reset values;
- the counters of the units (``ADC_SAT_CNT``, ``TX_UNDERRUN_CNT``,
  ``CHK_ERR_BITS``, ``CHK_ERR_WORDS``, the counts of ``SEQ_STATUS``, the
  ``EYE`` and ``BURST`` tables) are zero and ``MSE`` and ``SNR`` hold their
  reset values;
- the sequencer is in its reset state, so with ``CTRL.SEQ_EN`` set it starts
  again from RESET as after a reset;
- every RW register, ``INT_STATUS``, the interrupt line and the shadow bank
  keep their values. The lane reset sets no ``INT_STATUS`` bit. The signal
  detect flag and the CDR and checker locks that it clears give no LOS, LOL
  or CHK_LOL, and the bits set at the end of cycle s + 4 are those of events
  that the units gave up to cycle s + 3, in the old rate.

The phase accumulator of the clock recovery loop (section `Loop filter`_),
all 31 bits, is kept through the lane reset, because the interpolator step is
the same time in both rates (section `PHY requirements`_) and the phase keeps
its meaning across the change. The loop makes no update in cycle s + 4, and
a vote word that enters ``nt_cdr`` up to cycle s + 4 makes none later.
``o_pi_code`` in s + 4 shows the updates up to the end of s + 3, as in any
cycle. From s + 5 it holds that value until the first update of the new rate,
which is made by the first valid vote word entering ``nt_cdr`` from s + 5 on
with the loop enabled and not held (section `Loop filter`_). Every other state
of ``nt_cdr``, the integrator I and its copies among them, takes its reset
value at the end of s + 4, as listed in the nt_cdr Clock Recovery document,
section Ports. The new rate therefore starts from the kept phase with I = 0,
and the code moves at most one step per cycle in every cycle with ``i_rst_n``
high.

On the transmit side, every host word taken up to cycle s leaves
``o_dac_data`` exactly once, in order and in the old rate, by cycle s + 3. No
word is taken from cycle s + 1 to s + 5. The pre-cursor tap of the last
symbol of the word taken in cycle s sees the first symbol of a word of zero
bits, as after any cycle without a word. ``o_dac_data`` is zero from cycle
s + 4 to s + 8, and from cycle s + 9 on it carries the words of the new rate
sent from cycle s + 6 on. With the host source selected, the transmitter
counts the three DRAIN cycles in ``TX_UNDERRUN_CNT`` as it counts any cycle
without a word, and the lane reset then clears the counter. These cycles set
no ``INT_STATUS.TX_UNDERRUN``.

On the receive side, words of the old rate reach the host port as usual up
to cycle s + 3. Words in flight at the lane reset are discarded, so no word
is half of one rate. ``o_rx_valid`` is low from cycle s + 4 until the first
valid receive word of the new rate reaches the host port, at the latency of
section `Latency`_ from cycle s + 5.

Requests during a rate change
-----------------------------

A rate change meets the other requests on the banks, the registers and the
ports as listed below. The lane reset is the top row of the live-bank
arbitration of section `Requests that meet`_.

.. table:: Requests during a rate change

   =====================================  ==================================================================
   Request                                Outcome
   =====================================  ==================================================================
   host commit due in s + 1 to s + 5      held, and applied once in cycle s + 6, or in s + 7 if a forced
                                          restore or fallback meets it there
   ``CMD.COMMIT`` completed in s + 5      applied in cycle s + 6, together with a held commit as one commit
   snapshot command or step in DRAIN      applied as usual to the banks of the old rate, which the lane reset
                                          then replaces
   preset load in DRAIN                   as a snapshot command
   snapshot command, step or preset load  dropped in cycle s + 4, and ``INT_STATUS.ROLLBACK`` and
                                          ``INT_STATUS.FALLBACK`` are not set
   the same in cycle s + 5                applied as usual to the banks of the new rate (the sequencer, in its
                                          reset state, issues none)
   APB access phase in cycle s + 4        waits for ``o_pready`` and completes in cycle s + 5 with the
                                          register values of cycle s + 4
   APB access phase in s + 5 or s + 6     as in any other cycle
   SLICE write in DRAIN                   applied, then replaced by the reset value at the end of cycle s + 4
   ``CTRL.RATE`` write                    as stated in section `Rate change`_
   ``i_rst_n`` low                        ends the change, rate in force R106
   =====================================  ==================================================================

A host commit is due in the cycle after its ``CMD.COMMIT`` access phase, so
the commits held are those with an access phase from cycle s to s + 3 (an
access phase in cycle s + 4 completes in s + 5). Every request held in one
change merges into the one held commit. ``STATUS.COMMIT_PEND`` is high from
the cycle after the first held cycle to the cycle in which the commit is
applied.
A held commit copies the shadow bank as it stands in the cycle in which it is
applied, so SHADOW writes made during the change are part of it, and a
SHADOW write whose access phase is in that cycle lands in the shadow bank
only. It sets ``INT_STATUS.COMMIT_DONE`` and clears the preset flag at the end
of that cycle, and the ADC word presented in the next cycle is the first with
the host's set. A host that wants its own set in the new rate commits it
during or after the change.


Number formats
==============

The FFE output LSB is the unit for levels, thresholds, the DFE taps, errors and
MLSE expected values, so the detectors need no rescaling. Decisions are 2-bit
level indices 0 to 3 for the nominal symbols -3, -1, +1 and +3.

.. table:: Number formats

   ======================  =========  ==========================================================
   Quantity                Format     Meaning
   ======================  =========  ==========================================================
   ADC sample x            s8         ADC LSB
   slice offset o(s)       s10.2      ADC LSB, value = code / 4
   slice gain g(s)         u10.9      value = code / 512, reset 512 (1.0)
   corrected sample        s8         ADC LSB
   FFE tap c(k)            s10.7      value = code / 128
   FFE output y            s10        1/4 ADC LSB (the FFE output LSB)
   PAM4 level L(q)         s10        FFE output LSB
   DFE tap h1              s10        FFE output LSB
   DFE tap h2              s10        FFE output LSB
   target a                u8.8       value = code / 256
   feedback F(p1, p2)      s13        FFE output LSB
   doubled threshold U     s12        twice the FFE output LSB
   error sample e          s12        FFE output LSB
   MLSE branch metric      u8         section `Sequence detector`_
   TX FIR tap              s6         DAC LSB per unit of nominal symbol
   DAC code                s7         DAC LSB
   PI code                 u7         1/64 of the 53.125 GBd UI, modulo 128
   CDR phase accumulator   u7.24      PI steps, modulo 128
   CDR integrator I        s27        2^-24 PI step per cycle
   ======================  =========  ==========================================================

Rounding is always half away from zero and is written rnd(). For an integer sum
v and a shift s, rnd(v / 2^s) is ``(v + 2^(s-1) - 1) >>> s`` for negative v and
``(v + 2^(s-1)) >>> s`` otherwise. Saturation to a signed n-bit range is written
sat_n(). No other rounding or saturation exists in the datapath.


Words, valid bit and coefficient sets
=====================================

Word valid
----------

Every word carries a valid bit through every pipeline. The valid bit of the
word in the ``nt_rxfe`` input register is zero in reset and one in every cycle
after reset. Every loop state holds its reset value until a valid word reaches
it, and it is updated only by valid words. The loop states are the FFE tail,
the DFE seed, the decoder and precoder carries, the MLSE tail block, the CDR
vote carry and loop filter, the adaptation correlators, the monitors and the
receive PRBS checker. The transmit path has its own valid bit, which is one in
every cycle after reset, and the transmit PRBS state, precoder carry and FIR
history change only while it is one.

Coefficient set
---------------

A coefficient set holds the detector mode, the main-cursor position m, the 24
FFE taps, h1, h2, a and the four levels. The set in the live bank when a word enters
the ``nt_rxfe`` input register is the set of that word. It travels with the
word, and every computation on a symbol uses the set of the symbol's own word:

- FFE output word w is computed entirely with set w, including the products on
  the tail samples of word w-1;
- the DFE decisions and errors of word w use set w, including the feedback from
  the seed, which is the last decision of word w-1;
- every MLSE branch metric uses the set of its symbol's word, so a window that
  straddles two words uses both sets;
- the detector mode of word w selects the decisions that reach the host.

The VGA and CTLE codes belong to the bank but act before the ADC, so they are
driven to their ports directly from the live bank and do not travel.

Banks
-----

``nt_regs`` and ``nt_adapt`` hold the banks below. Each bank holds a set plus
the VGA and CTLE codes.

.. table:: Coefficient banks

   ==========  =========  ==================================================================
   Bank        Owner      Content
   ==========  =========  ==================================================================
   shadow      nt_regs    written by APB, has no effect until committed
   committed   nt_regs    copy of the shadow bank at the last commit
   live        nt_adapt   the set in force, changed by commit, adaptation and restore
   candidate   nt_adapt   live bank captured by the sequencer
   last-good   nt_adapt   promoted candidate, restored on rollback
   ==========  =========  ==================================================================

Each rate has its own reset set. All banks reset to the reset set of R106, and
a rate change loads the committed, live and last-good banks with the reset set
of the new rate (section `Rate change`_). The reset set of a rate is a
long-reach preset for the class of channel the block is built for: smooth
copper with 25 dB insertion loss at the rate's Nyquist frequency, of
which 10 dB is skin effect, and input noise of 0.042 TX units RMS in R106 and
0.0435 in R212. The preset
is the double-precision MMSE solution for that channel at CTLE code 8 and VGA
code 32, solved jointly for the 24 FFE taps and the first post-cursor, with
h2 = 0, at the sampling phase and main-cursor position of highest unbiased SNR. It is scaled
so that the largest expected value 3 (g + f1) is 384 FFE output LSB, where g
is the equalized main cursor and f1 the first post-cursor, and rounded to the
bank formats (taps rnd(32 K c(k)); levels, h1 and a from the response of the
rounded taps). Because the MLSE target 1+aD has no second tap, a set with h2
not zero suits only DFE mode, and the preset is solved with h2 = 0 so that it
suits both detector modes. The reset sets of the two rates are listed below.

.. table:: Reset set

   ===========  ==================================  ==================================
   Field        R106                                R212
   ===========  ==================================  ==================================
   MODE         DFE                                 DFE
   MAIN_POS     1                                   1
   FFE_TAP      2, -25, 215, 47, -57, -2, -11, -5,  3, -27, 206, 46, -54, 0, -10, -5,
                -4, -3, -3, -2, -2, then -1 for     -4, -3, -2, -2, then -1 for taps
                taps 13 to 21, 0, -1                12 to 21, 0, -1
   H1           51                                  52
   H2           0                                   0
   A            172                                 174
   LEVEL        -230, -77, +77, +230                -229, -76, +76, +229
   VGA          32                                  32
   CTLE         8                                   8
   ===========  ==================================  ==================================

The preset does not fit the near-end loopback. Before it uses the loopback, a
host commits the loopback set: mode DFE, m = 0, c(0) = 128 (1.0) and every other
tap 0, h1 = 0, h2 = 0, a = 0, levels -504, -168, +168, +504, VGA 32 and CTLE 0. Its
levels match the near-end loopback with the reset TX FIR.

A commit (``CMD.COMMIT``) copies the whole shadow bank into the committed bank
and the live bank in one cycle, so the next word uses the new set in full. For
a ``CMD.COMMIT`` write whose access phase is in cycle t, the banks change at the
end of cycle t + 1, the ADC word presented in cycle t + 2 is the first with the
new set, ``o_vga_code`` and ``o_ctle_code`` show the new codes from cycle
t + 2, and ``INT_STATUS.COMMIT_DONE`` is set at the end of cycle t + 1, so a
read whose setup phase is in cycle t + 2 or later returns it set and
``o_irq`` follows from cycle t + 3.
In this specification a host commit is applied in the cycle in which the
committed bank takes the shadow bank, cycle t + 1 or, when held behind a
restore or fallback, cycle t + 2. A preset load (section `Presets`_) is never
a host commit.
Slice offsets and gains belong to ``nt_rxfe`` and the frequency integrator to
``nt_cdr``, and each owner keeps its own candidate and last-good copies.

Presets
-------

``nt_regs`` holds a ladder of three channel-class presets per rate in a
constant table, so that a lane can come up without a host commit on channels
of lower loss than the long-reach class. The ladder in use is the ladder of
the rate in force, and P0 of each ladder is the reset set of its rate. P1 is for the 20 dB class and P2 for
the 15 dB class, smooth copper of the same kind (40 % of the loss at Nyquist
from skin effect) with the same input noise. Each preset is a whole bank plus
a VGA target. P1 and P2 were solved as the reset set was: the double-precision
MMSE solution at VGA code 32 on the testbench channel of the class, at the
sampling phase and main-cursor position of highest unbiased SNR, scaled and
rounded to the bank formats in the same way. Their CTLE code is the code from
0 to 15 with the highest unbiased SNR. The SNR varies by less than 0.2 dB
across the codes on both channels, and P0 keeps code 8. The VGA target of a
preset is the mean ADC magnitude on its channel at the preset's VGA and CTLE
codes and sampling phase, over 2,000 words of PRBS-31, rounded to a whole LSB.
The script that solves them (``dv/tests/cases/solve_presets.py``) also gives
P0 and its target again. The scalar fields of the presets of both rates are
listed below.

.. table:: Presets

   ===========  ==========  ==========  ==========  ==========  ==========  ==========
   Field        R106, P0    R106, P1    R106, P2    R212, P0    R212, P1    R212, P2
   ===========  ==========  ==========  ==========  ==========  ==========  ==========
   MODE         DFE         DFE         DFE         DFE         DFE         DFE
   MAIN_POS     1           1           0           1           1           1
   H1           51          46          39          52          48          40
   H2           0           0           0           0           0           0
   A            172         146         114         174         151         118
   LEVEL        -230, -77,  -243, -81,  -265, -88,  -229, -76,  -242, -81,  -262, -87,
                +77, +230   +81, +243   +88, +265   +76, +229   +81, +242   +87, +262
   VGA          32          32          32          32          32          32
   CTLE         8           8           7           8           9           7
   VGA target   26          33          47          27          32          48
   SNR (dB)     19.26       22.66       26.00       19.24       22.60       25.88
   ===========  ==========  ==========  ==========  ==========  ==========  ==========

The FFE taps of the presets of both rates are listed below.

.. table:: Preset FFE taps

   =====  =========  =========  =========  =========  =========  =========
   Tap    R106, P0   R106, P1   R106, P2   R212, P0   R212, P1   R212, P2
   =====  =========  =========  =========  =========  =========  =========
   0      2          1          -5         3          1          0
   1      -25        -13        121        -27        -13        -6
   2      215        162        36         206        161        117
   3      47         46         -9         46         54         36
   4      -57        -25        -4         -54        -20        -9
   5      -2         -5         -4         0          -2         -3
   6      -11        -7         -3         -10        -6         -4
   7      -5         -5         -2         -5         -4         -3
   8      -4         -3         -2         -4         -3         -2
   9      -3         -3         -1         -3         -3         -2
   10     -3         -2         -1         -2         -2         -1
   11     -2         -2         -1         -2         -2         -1
   12     -2         -1         -1         -1         -1         -1
   13     -1         -1         -1         -1         -1         -1
   14     -1         -1         -1         -1         -1         -1
   15     -1         -1         0          -1         -1         0
   16     -1         -1         0          -1         -1         0
   17     -1         -1         0          -1         -1         0
   18     -1         -1         0          -1         -1         0
   19     -1         -1         0          -1         -1         0
   20     -1         -1         0          -1         -1         0
   21     -1         0          0          -1         0          0
   22     0          0          0          0          0          0
   23     -1         -1         0          -1         -1         0
   =====  =========  =========  =========  =========  =========  =========

``nt_regs`` keeps a preset flag, which says that the committed bank holds a
preset, and a preset index i. Reset and the lane reset of a rate change set
the flag and set i to 0. A host commit clears the flag at the end of the cycle
in which it is applied, and the committed bank then holds the host's set. While the flag is set, the VGA
target in force is the target of preset i, and ``ADAPT_CTRL.VGA_TARGET`` is
ignored. While it is clear, the target in force is ``ADAPT_CTRL.VGA_TARGET``.
The flag and i are registers, so a change at the end of cycle t is in force
from cycle t + 1.

A preset load is issued only by the preset search of the sequencer (section
`Preset search`_). A load applied in cycle t loads preset P((i + 1) mod 3) of
the rate in force into the committed bank and, exactly as a commit does, into
the live and last-good banks, and discards the candidate, all at the end of
cycle t. It
sets i to (i + 1) mod 3 and zeroes the frequency integrator as a fallback
does, also at the end of cycle t. The ADC word presented in cycle t + 1 is the
first with the new set, and ``o_vga_code`` and ``o_ctle_code`` show its codes
from cycle t + 1. A load changes neither the slice offsets and gains nor the
integrator's candidate and last-good copies. It is not a host commit applied,
so it does not set ``INT_STATUS.COMMIT_DONE`` and does not clear the flag. A
load that arrives while the flag is clear is dropped and has no effect.

Requests that meet
------------------

Several writers can meet on the live bank in one cycle. A commit meets the
other requests in the cycle after its ``CMD.COMMIT`` access phase, in which it
would change the banks. The outcome is fixed:

.. table:: Live-bank arbitration

   ===================================  ======================================================
   Requests in one cycle                Outcome
   ===================================  ======================================================
   lane reset with any other request    reset set of the new rate loaded, commit held until
                                        the change ends, every other request dropped
   restore and commit                   restore applied, commit held and applied next cycle
   restore and adaptation step          restore applied, step dropped
   commit and adaptation step           commit applied, step dropped
   restore, commit and step             restore applied, commit next cycle, step dropped
   fallback with commit, step or both   fallback applied, commit held, step dropped
   ===================================  ======================================================

Outside a rate change a held commit is applied in the next cycle without a
restore, because the sequencer never issues a restore in two consecutive
cycles. A commit due during a rate change is held until the change ends
(section `Requests during a rate change`_). A restore clears the
adaptation correlators. ``STATUS.COMMIT_PEND`` is high while a commit is held,
and ``INT_STATUS.COMMIT_DONE`` is set when it is applied.

A restore takes the detector mode, m, the CTLE code, every coefficient that is
frozen by ``ADAPT_FREEZE`` in the cycle of the restore and c(m-1) for m > 0
(never adapted in tracking) from the committed bank, and only the adapting
coefficients from the last-good bank. A commit also copies the committed bank
to last-good and discards the candidate, so a host commit survives every
rollback. A fallback loads the live and last-good banks from the committed bank
and discards the candidate. A commit or a fallback wins over a capture or
promote in the same cycle. A promote with no candidate captured since the last
commit, fallback or reset has no effect, and a promote and a capture in one
cycle move the old candidate to last-good and load the new one. The sequencer
issues at most one snapshot command per cycle, so these last meetings arise
only when the commands are forced from outside (section Test access), and the
bank owners still give them the outcome above. ``INT_STATUS.ROLLBACK`` is set by every restore and
``INT_STATUS.FALLBACK`` by every fallback, at the end of its cycle.

Other meetings on one resource:

- an APB write and a hardware update of the same register field (a slice offset
  or gain) in one cycle: the APB write is applied and the hardware update of
  that cycle is dropped;
- a hardware set and an APB write-one-to-clear of the same ``INT_STATUS`` bit in
  one cycle: the bit stays set;
- a ``CMD.CLR_CNT`` and a counter increment in one cycle: the counter is cleared
  and the increment is lost;
- a SHADOW write and a commit being applied in one cycle (a held commit meets
  the first SHADOW write that can follow its ``CMD.COMMIT``): the commit copies
  the shadow bank as it stood at the end of the ``CMD.COMMIT`` access phase,
  and the write lands in the shadow bank only;
- a SLICE write and a capture, promote, restore or fallback in one cycle: the
  write loads the live, host, candidate and last-good copies of its slice, and
  the command acts on every other slice;
- a commit and a capture or promote in one cycle: the commit wins for the
  coefficient banks as above, and the slice and integrator copies, which a
  commit does not touch, take the capture or promote as usual;
- a ``CMD.SEQ_RESTART`` and a snapshot command in one cycle: the command is
  applied and the restart follows (section `Sequencer`_);
- several command bits in one ``CMD`` write: each acts as if written alone.

A preset load meets the other requests in the cycle in which ``nt_regs``
would apply it. The outcome is fixed:

.. table:: Preset load arbitration

   ===================================  ======================================================
   Requests in one cycle                Outcome
   ===================================  ======================================================
   load and host commit                 commit applied (or held, as above), load dropped,
                                        and the search ends because the flag is cleared
   load and a held host commit          the same as load and host commit
   load and fallback                    both applied: the committed bank takes the next
                                        preset and the fallback loads the live and
                                        last-good banks from it
   load, fallback and host commit       fallback applied, commit held and applied in the
                                        next cycle, load dropped
   load and restore                     restore applied, load dropped
   load and adaptation step             load applied, step dropped
   load and capture or promote          load wins for the coefficient banks, the slice and
                                        integrator copies take the capture or promote
   ===================================  ======================================================

The sequencer issues a load together with a fallback when a fallback steps the
ladder, and never with a restore, capture or promote, so the rows of a load
with a restore and with a capture or promote arise only when requests are
forced from outside (section `Test access`_).
A ``CMD.SEQ_RESTART`` or a fall of ``CTRL.SEQ_EN`` in the cycle in which the
sequencer decides a load takes priority, and no load is issued. In the cycle
in which a load is applied, a restart or a fall of ``CTRL.SEQ_EN`` leaves it
applied, as for a snapshot command, and the restart or disable follows.

Test access
-----------

A meeting of two requests in one cycle, and a counter at its limit, are hard
to reach from the ports alone. The simulation build therefore makes the nets
and counters below visible to the testbench, named by their path below
``nt_top``. A net forced before a rising clock edge and released before the
next one carries a request in exactly that one cycle. A deposit loads a
counter, which then counts on from that value.
These are simulation handles only and no register or port controls them.

.. table:: Nets and counters for forcing and preloading

   ===================================  ===================  =======  ===============================================
   Path                                 Type                 Access   Use
   ===================================  ===================  =======  ===============================================
   ``snap``                             ``snap_cmd_t``       force    snapshot command to every bank owner
   ``u_adapt.step_valid``               logic                force    adaptation step request of the live bank
   ``u_adapt.step_up``                  ``coef_mask_t``      force    coefficients stepped up by one LSB
   ``u_adapt.step_down``                ``coef_mask_t``      force    coefficients stepped down by one LSB
   ``u_mon.u_chk.err_bits_r``           32 bits              deposit  ``CHK_ERR_BITS``
   ``u_mon.u_chk.err_words_r``          32 bits              deposit  ``CHK_ERR_WORDS``
   ``u_mon.u_burst.count_r``            16 x 32 bits         deposit  ``BURST[l]`` in bits 32 l + 31 to 32 l
   ``u_rxfe.sat_cnt_r``                 32 bits              deposit  ``ADC_SAT_CNT``
   ``u_tx.underrun_cnt_r``              32 bits              deposit  ``TX_UNDERRUN_CNT``
   ``preset_load``                      logic                force    preset load request to ``nt_regs``
   ===================================  ===================  =======  ===============================================

A forced ``snap`` reaches ``nt_adapt``, ``nt_cdr``, ``nt_rxfe`` and
``nt_regs`` as if the sequencer had issued it, and the sequencer itself does
not see it. A restore or fallback must not be forced in the cycle after a
restore or fallback, and commands forced together in one cycle have the
outcomes of section `Requests that meet`_. A forced step acts on the live bank
as stated in the Adaptation Unit document, section Requests, with
``coef_mask_t`` of the package ``nt_regs_pkg`` (bit k for FFE tap k, then h1,
a, the four levels, the VGA code and h2), and ``step_up`` and ``step_down``
must not both be set for one coefficient. It steps every coefficient of its
masks except frozen ones, within the clamps and, for h2 while an MLSE switch
is pending, only toward zero. The conditions under which the update engine
may step a coefficient (Adaptation Unit document, section Update engine) do
not apply to it, among them c(m-1) only while the CDR loop is disabled, L(3)
only with ``ADAPT_CTRL.MAIN_EN`` clear and h2 only outside adaptation stage 0.
A step request in a cycle with a commit, restore or fallback is dropped. A
deposited counter saturates at 2^32 - 1 as stated for it. A forced
``preset_load`` reaches ``nt_regs`` as if the sequencer had issued it, and the
sequencer does not see it.


Receive datapath
================

Front end
---------

``nt_rxfe`` registers the ADC word, or the loopback word when ``CTRL.LOOPBACK``
is set. Loopback sample i is the DAC code of symbol i times two, so the DAC range
maps onto the ADC range. The DAC word looped back in cycle t enters the input
register at the end of cycle t, as an ADC word presented in cycle t would.

Samples 0 to A - 1 of a word are active, with A the active count of section
`Line rate`_. In R106 the upper half of the ADC or loopback word has no effect,
and the upper half of the corrected word is zero.

Sample i is corrected with the offset and gain of slice s = i mod 32:

   x'(i) = sat_8( rnd( (4 x(i) - o(s)) g(s) / 2^11 ) )

where o and g are the codes of section `Number formats`_. The product is exact.
The word in the input register is corrected with the live slice offsets and
gains held in that cycle, so a slice update (APB write, restore or fallback)
applied at the end of cycle t first acts on the word presented in cycle t. An
APB write of ``SLICE[s]`` loads the live, candidate and last-good copies of
slice s and a host copy, and wins over every hardware update of slice s in that
cycle. A restore loads the live copies from last-good, and a fallback loads
them from the host copies.

The saturation counter ``ADC_SAT_CNT`` adds the number of active
input-register samples equal to -128 or +127 in every valid word, saturates at
2^32 - 1 and is cleared by ``CMD.CLR_CNT``. A rail sample of the word presented
in cycle t is counted in cycle t + 3. ``INT_STATUS.ADC_SAT`` is set in every cycle in which the count
rises.

Signal detect accumulates the magnitudes of the active corrected samples of
valid words over a window of 2^(``SIGDET.WIN``+4) cycles, starting with the
first valid word after reset. At the end of each window, with S the sum and
n = ``SIGDET.WIN``+4, the detect flag is set if S >= A ``SIGDET.ON`` 2^n,
cleared if S < A ``SIGDET.OFF`` 2^n and kept otherwise, so ``SIGDET.ON`` and
``SIGDET.OFF`` are mean magnitudes per sample in both rates. The flag resets
to zero and appears in ``STATUS.SIG_DET`` at most 4 cycles after the window
ends. The magnitude of -128 is 128. The window counts valid words at the output
of ``nt_rxfe`` and closes with the word that brings the count to 2^n. A word at
the output in cycle t is counted with the ``SIGDET.WIN`` of cycle t + 1, and a
closing window is compared with the ``SIGDET.ON`` and ``SIGDET.OFF`` of the
cycle that updates the flag. The set test
takes priority when both tests hold, and a ``SIGDET.WIN`` lowered during a
window closes it at the next valid word with the new n.

Slice adaptation is described in section `Slice adaptation`_. Its sums take
the A / 32 active samples of each slice in a word (5 in R106 and 10 in R212 at
full size), and its offset dead zone is a slice mean in both rates.

Feed-forward equalizer
----------------------

FFE output j of word w, for every active symbol j = 0 to A - 1, is

   y(j) = sat_10( rnd( sum_{k=0..23} c(k) x'(j - k) / 2^5 ) )

with the taps of set w. Negative indices j - k reach the last 23 active
corrected samples of the valid words before word w (samples A - 23 to A - 1
of word w-1 when A is 23 or more), which are zero until enough valid words have
passed. The sum is exact (23 bits). In R106 the upper half of the
FFE output word carries no meaning.

The main-cursor position m names the tap that holds the gain reference. It does
not change the datapath: the symbol whose main-cursor sample is x'(i) leaves as
y(i + m). The last m symbols of an ADC word therefore leave in the next FFE word,
one cycle later. The adaptation regressor of tap k for output j is x'(j - k).

Loop-break DFE
--------------

The DFE output is defined by the serial one-symbol-at-a-time DFE below, and the
loop-break structure must produce exactly the same decisions on every symbol.
With p1 = d(n-1) and p2 = d(n-2) the two previous decisions, the feedback value
is

- DFE mode: F(p1, p2) = h1 s(p1) + h2 s(p2), with s(0..3) = -3, -1, +1, +3;
- MLSE mode: F(p1, p2) = rnd( a L(p1) / 2^8 ), the same for every p2.

F is exact and never saturated. At the largest taps it reaches 3072, which
needs the 13 bits of its format. The decision is the number of thresholds met,

   d(n) = sum_{k=1..3} [ 2 (y(n) - F(d(n-1), d(n-2))) >= L(k-1) + L(k) ]

with exact arithmetic. Levels out of order still give a defined decision. The
recurrence runs over the active symbols of each valid word in order, symbols 0
to 159 in R106 and 0 to 319 in R212. The seed pair (d(-1), d(-2)) of word w is
the last active decision and the one before it of the previous valid word
(symbols 159 and 158 in R106, 319 and 318 in R212), and both are zero until a
valid word has passed. With h2 = 0 every decision equals that of a one-tap DFE
with the same h1.

In R106 the upper half of ``i_y`` has no effect on any decision, error, seed or
later word of the active half. The upper half of the DFE decisions and error
samples carries no meaning in R106, and no unit depends on it.

The hardware compares 2 y(n) with the doubled shifted threshold
U_k(p1, p2) = L(k-1) + L(k) + 2 F(p1, p2), saturated to -1024 .. +1024. This
saturation is exact because 2 y lies in -1024 .. +1022, so a threshold above
the range is never met and one below it is always met. Only the thresholds
saturate.

The error sample is

   e(n) = sat_12( y(n) - F(d(n-1), d(n-2)) - L(d(n)) )

with the set of the symbol's word, in both modes and both rates. Symbols 0 and
1 take their earlier decisions from the seed pair. The difference is formed
exactly (it lies in -4095 .. +4095) before the saturation, so the sign of e(n)
is always right, and every error of a lane whose largest expected value stays
in the FFE output range is exact.

Sequence detector
-----------------

The trellis state is the last decision. The expected value of the transition
from state p to state q is E(p, q) = L(q) + F_MLSE(p), with
F_MLSE(p) = rnd(a L(p) / 2^8) from the symbol's own set. The branch metric of
symbol n for that transition is

   BM(n, p, q) = min( ((abs(y(n) - E(p, q)) + R) >> S)^2, 2^W - 1 )

with S = 3, W = 8 and R = 2^(S-1). S and W come from the metric sweep
of the Channel and Receiver Models document.

Symbol n of a word belongs to block b(n) = floor(n / 16). The block matrix of
a block is the (min, +) product of its 16 branch matrices, and the detector
decides each block from a 48-symbol window made of the previous block
(warm-up), the block itself and the next block (tail). The active blocks of a
word are the blocks of its active symbols, blocks 0 to 9 in R106 and 0 to 19 in
R212, and the last of them is the last active block. The previous block of
block 0 is the last active block of the previous valid word, and the next block
of the last active block is block 0 of the word that enters ``nt_mlse`` in the
next cycle. If that word is not valid, the next block matrix is all zero. Until
a valid word has passed, the previous block matrix is all zero. Both rates take
the same number of cycles through the detector.

In R106 no decision of the lower half depends on a symbol of the upper half,
and the detector's decisions for the upper half are not defined.

The decisions are defined by the following algorithm, which the model and the
hardware implement identically. Products, minima and argmins use exact integers.

1. Branch matrices B_n(p, q) = BM(n, p, q).
2. Block matrix by a four-level tree. Level 1 forms B_{2i} x B_{2i+1} for i = 0
   to 7, level 2 pairs the level-1 results in order, and so on. The product
   (A x C)(p, q) = min_r A(p, r) + C(r, q) stores the argmin r for every (p, q).
3. Warm-up vector v0(q) = min_p M_prev(p, q).
4. Block step v1(q) = min_p v0(p) + M(p, q), storing the argmin p.
5. Tail step v2(q) = min_p v1(p) + M_next(p, q), storing the argmin p.
6. End state e2 = argmin_q v2(q). Block-end state e1 = argmin of step 5 at e2.
   Block-start state e0 = argmin of step 4 at e1.
7. The 16 decisions of the block are expanded from (e0, e1) through the stored
   argmins of the tree: the level-4 argmin at (e0, e1) is decision 7, the
   level-3 argmins give decisions 3 and 11, and so on, down to level 1, and
   decision 15 is e1.

Every argmin takes the lowest index among equal values. The decisions of word w
leave with the set and mode of word w.

Decoder
-------

``nt_dec`` takes the decisions of the path selected by the detector mode. It
inverts polarity (q to 3 - q) when ``CTRL.RX_INVERT`` is set, then decodes the
precoder as g(n) = (q(n) + q(n-1)) mod 4 when ``CTRL.RX_PRECODE`` is set, with
q(n-1) carried across valid words from zero. It then Gray demaps symbol 0, 1, 2,
3 to bits b1 b0 = 00, 01, 11, 10. Symbol i fills host bits 2i+1 (b1) and 2i (b0).

The decoder works on the A active symbols of each word, symbols 0 to A-1, with
A = 160 in R106 and A = 320 in R212 at full size (``N_SYM``/2 and ``N_SYM`` in a
reduced build). The same A is used by the transmit path and the monitors. The
carry is symbol A-1 after the polarity inversion. In R106 bits 320 to 639 of
``o_rx_data`` are zero in every cycle, and the decisions of symbols 160 to 319
have no effect.

Detector mode change
--------------------

The two detector paths differ in depth by D = 6 cycles, the MLSE latency (10)
less the DFE decision latency (4) of section `Latency`_. In each
cycle the decoder sees the word leaving the DFE path and the word leaving the
MLSE path, which is D words older. If both have the same mode, that mode's
word is decoded. A word whose valid bit is low counts as DFE mode
and is never decoded. If the modes differ, the cycle is a seam cycle: nothing is
decoded, the decoder carry holds and ``o_rx_valid`` is low. ``o_rx_valid`` is
also low in the first cycle after the last seam cycle, because that word was
decoded with a carry from the other path. A decoded word is valid only if the
previous cycle decoded a word from the same path, or if it is the first word
decoded after reset, so that its carry is right. A word decoded from the MLSE
path is also not valid if a word was decoded from the DFE path in any of the
previous D cycles, because those DFE words are newer. Mode changes closer than
D words apart therefore drop more words but never reorder them. A single
switch gives exactly D + 1 = 7 cycles with ``o_rx_valid`` low, and:

- DFE to MLSE at word s: the valid words run up to s-1 and resume at s+1. Word s
  is dropped.
- MLSE to DFE at word s: the valid words run up to s-7 and resume at s+7. The 13
  words s-6 to s+6 are dropped.

No word is repeated and the valid words stay in order.

A set in MLSE mode with h2 not zero is never put in force as it stands,
because neither the one-tap tentative DFE nor the 1+aD trellis removes the
second post-cursor that h2 cancels, and the FFE of a set adapted in DFE mode
leaves that post-cursor to h2. When a commit, restore or fallback loads such a
set into the live bank, ``nt_adapt`` loads it in DFE mode and holds the MLSE
mode pending. While the switch is pending, the step of h2 at each of its
visits by the update engine is one LSB toward zero in place of its sign-sign
decision, with the rules of the Adaptation Unit document for when h2 may step.
h2 waits on a window on which the FFE tap on the second post-cursor is still
due to step, but never on two windows in a row, so the FFE takes the second
post-cursor over about as fast as h2 gives it up, and the drain of an h2 of
magnitude n takes between n and 2n windows. The step that brings h2 to zero also puts the live set in MLSE mode,
and from there the switch is the seamless switch of a set with h2 = 0 described
above. A load of a set in DFE mode or of a set with h2 = 0 ends a pending
switch. While the loops do not run, or while ``ADAPT_FREEZE.H2`` is set, h2
does not step and the lane stays in DFE mode. ``o_link_up`` is not affected.
The LIVE bank reads the DFE mode while the switch is pending, and the
COMMITTED bank reads the mode that was committed. A pending switch takes one
adaptation window of the gear in force for every LSB of h2.


Transmit path
=============

``nt_tx`` selects the source with ``CTRL.TX_SRC``: host bits, PRBS-15, PRBS-31 or
all zeros. It works on the A active symbols of each word (section `Decoder`_),
which take host bits 0 to 2A-1. PRBS-15 is s(n) = s(n-15) xor s(n-14) and
PRBS-31 is s(n) = s(n-31) xor s(n-28). The generator state resets to all ones
and advances by 2A bits (320 in R106, 640 in R212) in every valid cycle,
whichever source is selected. Bit k of word t after reset is s(2A t + k) for
k < 2A, so bit 0 is first in time, the first word after reset starts with s(0)
computed from the all-ones state, and both rates send the same sequence.

Symbol i takes bits b1 = bit 2i+1 and b0 = bit 2i and Gray maps b1 b0 = 00, 01,
11, 10 to g = 0, 1, 2, 3. With ``CTRL.TX_PRECODE`` set the precoder sends
p(n) = (g(n) - p(n-1)) mod 4, with p(n-1) carried across words from zero, so
symbol 0 of a word uses symbol A-1 of the previous word. Otherwise
p(n) = g(n).

The FIR acts on the nominal symbols a(n) = 2 p(n) - 3:

   dac(n) = sat_7( c_pre a(n+1) + c_main a(n) + c_post1 a(n-1) + c_post2 a(n-2) )

with the taps of ``TX_FIR``. The history a(n-1), a(n-2) of the first word after
reset is -3 (symbol 0). a(n+1) of symbol A-1 of a word is symbol 0 of the next
word, so the FIR runs one word behind the map, and the history of symbols 0
and 1 comes from symbols A-2 and A-1 of the previous word. The DAC word is the
loopback word. ``o_dac_data`` is zero until the first transmit word reaches it.
In R106 codes 160 to 319 of ``o_dac_data`` are zero in every cycle, and host
bits 320 to 639 have no effect. PRBS-15 and PRBS-31 have separate generators,
and both advance in every valid transmit cycle.

A host word taken in cycle t appears on ``o_dac_data`` in cycle t + 3 in both
rates. The depth is the constant ``TX_LATENCY`` of the package ``nt_pkg``.


Clock recovery
==============

Votes
-----

``nt_cdr`` takes the error samples and decisions of the DFE error stage. With
sgn(e) = +1 for e >= 0 and -1 otherwise, and sgn(d) = +1 for d >= 2 and -1
otherwise, active symbol n votes

   v(n) = ( sgn(e(n)) sgn(d(n-1)) - sgn(e(n-1)) sgn(d(n)) ) / 2

which is -1, 0 or +1. e(n-1) and d(n-1) of symbol 0 are carried across valid
words from the last active symbol (159 in R106, 319 in R212), starting from
e = 0 and d = 0. The word vote is the sum of v(n) over the active symbols,
saturated to -128..127 in R106 (sat_8) and to -256..255 in R212 (sat_9), so
V keeps its range per symbol. A positive vote means the sampling instant is
early.

Loop filter
-----------

The loop updates in every cycle with a valid vote word while it is enabled and
not held. With kp and ki the gains of the active profile (acquire or track)
for the rate in force, from ``PROF_CDR[p]`` in R106 and ``PROF_CDR212[p]`` in
R212, values in units of 2^-24 PI step:

- P = V 2^kp and dI = V 2^ki;
- inc = P + I, with I the integrator before this cycle's update, and the
  applied increment is inc clamped to -2^24 .. +2^24, one
  step either way;
- phase = (phase + clamped inc) mod 2^31, and the PI code is phase[30:24];
- I = sat_27(I + dI' + F'), where F is the frequency step of the slip detector
  (zero unless the loop acquires, see Frequency acquisition), and dI' and F'
  equal dI and F except that each is replaced by zero when it pushes the same
  way as a clamped increment (inc > 2^24 and the term > 0, or inc < -2^24 and
  the term < 0).

A positive code step delays the sampling instant by one interpolator step,
the fixed time of section `PHY requirements`_. The code moves by -1, 0 or +1
modulo 128 in every cycle. The integrator range of +/-4 steps per cycle
covers +/-200 ppm (2.05 steps per cycle) in both rates. The vote word entering
``nt_cdr`` in cycle t is included in the PI code of cycle t + 3. The gains and
the acquire or track selection of a vote word are those in force in cycle t + 1,
and the enable and hold those of cycle t + 2. Phase and I reset to zero. The
lane reset of a rate change clears I and keeps the phase (section
`Rate change`_).

The one-step limit caps tracking at 97.7 ppm in both rates (section
`PHY requirements`_), below the 200 ppm that the requirements ask the lane to
acquire. The one-step limit is a correctness property of the requirements and
is kept, so the 200 ppm case is a known issue of the block.

An offset of x ppm, positive when the far-end symbol rate is above the local
sampling rate so that the sampling instant drifts late, is tracked with
I = -x 10^-6 160 64 2^24, which equals -x 10^-6 320 32 2^24 in R212. +200 ppm
is therefore I = -34,359,738 and -200 ppm is I = +34,359,738 in both rates,
both inside the 27-bit range. Because the clamp stops I from
growing further in the clamped direction, a loop driven beyond 97.7 ppm holds I
near one step and slips. The full range is reached by integral steps that start
inside the clamp. With kp = 0, P is V, so the clamp stays open while abs(I + V) <= 2^24, and
the update that crosses it is taken whole. From I = 0, four words with V = 98
at ki = 13, V = 77 at ki = 5, V = 26 at ki = 0 and V = 64 at ki = 19 give
I = 802,816 + 2,464 + 26 + 33,554,432 = 34,359,738, and the same words with
negated votes give -34,359,738. ``CDR_INTEG`` reads I.

Frequency acquisition
---------------------

A loop that slips through whole UIs cannot rely on its integrator to pull in,
because the vote averaged over a slipped UI is not zero on a real channel (about
-7.5 per word on the reference channel of the Channel and Receiver Models document, so that
the integrator walks the same way at either sign of offset). While the loop
acquires, a slip detector finds the direction of each slip and steps the
integrator against it.

The word vote traces two strong lobes as the sampling phase moves, a positive
one early of the lock point and a negative one late of it, separated on the far
side by a region around half a UI where the eye is closed and the vote is weak.
A phase that slips late crosses from the negative lobe through the weak region
into the positive lobe, and a phase that slips early crosses from the positive
lobe through the weak region into the negative lobe. The detector compares the
quiet spells of two successive changes of lobe. The longer one crossed the weak
region, and the lobe that follows it gives the direction of the slip.

The loop acquires in an update cycle when the word uses the acquire gains and
the loop flag of the lock detector is low. A vote is strong when V >= T, with sign s = +1, or
otherwise when V <= -T, with s = -1, where T = 8 ``FD_THR`` in R106 and
T = 16 ``FD_THR`` in R212, with ``FD_THR`` of the active profile. The
detector holds the sign S of the last strong vote (0 for none), the lobe length
L, the quiet count Q and the quiet count Q' of the last change of lobe. L, Q
and Q' are 12-bit counts that saturate at 4095. In every acquiring update cycle:

1. A vote that is not strong sets Q = min(Q + 1, 4095) and changes nothing else.
2. A strong vote with s = -S is a change of lobe. It gives the step
   F = -s 2^(17 + ``FD_STEP``) if ``FD_STEP`` is not zero and Q' < Q <= 8 L,
   and then sets Q' = Q.
3. A strong vote then sets L = min(L + Q + 1, 4095) if s = S and Q <= L >> 1,
   and L = 1 otherwise, and finally S = s and Q = 0.

F is zero in every other cycle. In every cycle in which the loop is disabled
or the loop flag is high, and in every cycle after one that selected the track
gains, S, L and Q are cleared and Q' is set to 4095, so the first change of
lobe of an acquisition only records its quiet spell. Cycles without an update change nothing else. The
detector acts on the integrator only, never on the phase, and it stops when
the loop flag is set, so the Mueller-Muller loop continues from the phase and
integrator that it holds at that point.

The lobes exist only where the eye at the DFE error stage is open. With the
loopback set on the reference channel (unity main tap, CTLE code 0) the word
vote stays within about +/-8 at every phase and has no zero crossing at the
optimum, so acquisition needs a coefficient set for the channel in the live
bank before the loop or the sequencer is enabled. The presets are such sets
for the 25, 20 and 15 dB classes, and on other channels the host commits one
(section Bring-up).

Lock detector
-------------

The lock detector keeps two flags, a loop flag that says the timing loop has
settled and an eye flag that says the eye at the DFE error stage is open.
``nt_cdr`` reports lock (``STATUS.CDR_LOCK``) while both are set. A loop can
settle at a phase where the eye is closed, for instance with a coefficient set
that does not fit the channel, and its votes then look just like those of a
locked loop. A loop that slips moves its sampling phase through the closed
part of the UI, so the eye flag also clears on every slip that the balance
does not catch.

The detector works on windows of 2^n cycles with a valid vote while the loop
is enabled, where n = ``CDR_LOCK1.WIN`` + 4. Each window is split into blocks
of 16 such cycles. For each block it forms two measures:

- the balance, abs(sum of V) >> 4 over the block, at most 128 in R106 and
  256 in R212;
- the wide share, min(W >> 1, 255), where W is the number of wide error
  samples in the block. A sample is wide when abs(e) > ``CDR_EYE.THR``,
  and only the first 32 symbols of each word are counted, one from each ADC
  slice, so W is at most 512 and the share is in units of 1/256.

At the end of a window, B is the largest block balance of the window, S the
largest wide share and M = min(abs(I_end - I_start) >> 12, 255), where I_start
is I before the window's first update and I_end is I after its last. The
measures are taken per block because a loop that slips through a whole UI
within one window averages its votes to nearly zero over the window. A window
is judged twice:

.. table:: Window judgement

   ======  =================================================  =================================================
   Flag    Good window                                        Bad window
   ======  =================================================  =================================================
   loop    B <= k ``BAL_LOCK`` and M <= ``MOV_LOCK``          B > k ``BAL_UNLOCK`` or M > ``MOV_UNLOCK``
   eye     S <= ``CDR_EYE.LOCK``, or ``CDR_EYE.THR`` = 0      S > ``CDR_EYE.UNLOCK`` and ``CDR_EYE.THR`` > 0
   ======  =================================================  =================================================

Here k is 1 in R106 and 4 in R212. The balance of a locked loop grows with
the active symbol count and with the UI fraction of one PI step, and both
double in R212. The movement, the wide share and their thresholds are the
same in both rates, and the eye count takes the first 32 symbols, which are
active in both. A window that is both good and bad for a flag is bad for it. Each flag is set
after two consecutive windows that are good for it and cleared after one
window that is bad for it. A window that is neither restarts the count of good
windows and keeps the flag. ``CDR_EYE.THR`` = 0 turns the eye test off, so
every window is good for the eye flag. The eye threshold acts on the error
samples as they enter ``nt_cdr``, and the other thresholds and the test
enable are read in the cycle that judges the window.

A window ends at the first counted cycle in which the low n bits of the count
of counted cycles are all ones, and the count then restarts from zero, so a
change of the window size applies to the running window. Windows stay
consecutive across cycles that do not count. The
flags change three cycles after the last counted cycle of the window. While
the loop is disabled the detector clears both flags and gives no loss of lock,
and the first window after the loop is enabled again starts with the first
counted cycle. Clearing lock while the loop is enabled, by either flag, is a
loss of lock, which sets ``INT_STATUS.LOL``.

The reset thresholds leave a wide margin between the reference channel at its
lock point and an eye closed by a set for another channel, and one stuck ADC
slice adds at most 8 to the share.

Snapshot
--------

The integrator has candidate and last-good copies, driven by the sequencer's
snapshot commands like the coefficient banks. A capture copies I to the
candidate and a promote copies the candidate to last-good, each from its value
before the cycle. A restore loads I from last-good and a fallback zeroes I. A
restore or fallback replaces the integrator update of its cycle, a fallback
wins over a restore, and the phase update of the cycle is unaffected. In one
cycle, a capture reads I before that cycle's update, a promote reads the
candidate before the capture, and a restore reads last-good before the
promote. A commit
does not change the integrator or its copies.


Loops and sequencer
===================

This section gives the behaviour of the loops. The cycle-exact rules of each
loop are in its unit document, cited below, which is part of this
specification.

Adaptation
----------

``nt_adapt`` owns the live bank. Correlators form sign(e) sign(regressor) sums
for every coefficient over the active symbols of each valid word and
accumulate them over a window of 2^(``adapt_win``+4) words from the active
profile. An update engine visits one coefficient group per cycle, steps each
coefficient whose accumulated correlation passes the dead zone by one LSB,
clamps it to its range and skips frozen ones. A coefficient steps when its
window sum A satisfies abs(A) > DEAD_ZONE 2^(WIN+4+r), where r is 0 in R106
and 1 in R212, so the dead zone keeps its meaning per symbol. In tracking (adaptation stage 2, which is also
the stage of manual adaptation) the loops shift to a tracking gear with the
window 2^(min(WIN + TRK_WIN, 15)+4) and the dead zone floor(DEAD_ZONE /
2^TRK_DZ), so the set dithers less around its optimum, except that the DFE
span rule below keeps DEAD_ZONE in the tracking gear while it acts with the
link up. The
VGA code keeps DEAD_ZONE in both gears. FFE-tap and active-tap terms count once per
active symbol, the inactive tap's term is weighted by 8 on every eighth active
symbol, level terms are weighted by 4 and the VGA term, which compares the
magnitude sum of the active samples with the target times their count, is
+/-16 per word in R106 and +/-32 in R212. The VGA term is counted once per
word, so it is scaled with the active symbol count like the dead zone, and
every loop steps in both rates. The exact rules are
in the Adaptation Unit document, section Adaptation rules. The FFE regressor of tap k for output j is x'(j - k), and the regressors and
decisions carried into the next word are those of its last active symbols. A
window restarts after every step that changes a tap, h1, h2, a or a level, so each
window holds only words of the set in force. The
main-cursor tap c(m) is the gain reference and is held unless its freeze bit is
cleared and ``ADAPT_CTRL.MAIN_EN`` is set. With ``MAIN_EN`` set the outer level
L(3) is held instead, so that the taps and levels cannot drift together in
scale. c(m-1) is never adapted while the CDR
loop is closed. h1 and a are both kept converged in both modes, the tap of the
inactive mode on a decimated subset of symbols with its own error.

h2 adapts by the same sign-sign rule with the regressor s(d(n-2)), where
d(n-2) of symbols 0 and 1 comes from the previous valid word. In DFE mode its
term counts once per symbol with the error sample e(n). In MLSE mode h1 and h2
are both taps of the inactive mode and adapt on the decimated subset with the
DFE-mode error e2(n) = y(n) - h1 s(d(n-1)) - h2 s(d(n-2)) - L(d(n)), formed
exactly. h2 has its own freeze bit ``ADAPT_FREEZE.H2`` and clamp (-512 to
511), steps in adaptation stages 1 and 2 like h1, and is taken from the
committed bank on a restore while it is frozen. In DFE mode h2 and the FFE
taps behind the cursor act on the same second post-cursor, as h1 and the FFE
act on the first, so the channel fixes only their sum.

``ADAPT_FREEZE.H2`` is clear at reset, so h2 adapts from reset in every stage
in which h1 adapts, and a lane that comes up alone is a two-tap DFE. While the
live set is in DFE mode and no MLSE switch is pending, a rule on the DFE span
shapes the steps. While h2 may step, the FFE tap on the second post-cursor is
driven toward zero unless its correlation pulls it outward by more than twice
the bound, so h2 takes that post-cursor over. While ``o_link_up`` is high an
FFE tap on the first or second post-cursor does not step with its DFE partner
on one window, a coefficient reverses its last step only when its
correlation exceeds four times the bound, and the dead zone is ``DEAD_ZONE``
in both gears. Manual adaptation keeps the plain tracking gear. The taps, bounds and
conditions are given in the Adaptation Unit document, section DFE span. A set
in MLSE mode with h2 not zero reaches MLSE mode only while ``ADAPT_FREEZE.H2``
is clear (section `Detector mode change`_).

The divergence guard flags levels out of order, adjacent levels closer than
``GUARD.MIN_SPACING``, or a window MSE above ``GUARD.MSE_LIMIT``. A tap at its
clamp counts only when the window MSE exceeds half of ``GUARD.MSE_LIMIT``, and
frozen taps are excluded, so a committed maximum DFE tap is legal. h1 and h2
follow the same rule. The guard
flags nothing until it is armed by an MSE window at or below
``GUARD.MSE_LIMIT``, so a lane that is still acquiring is never flagged.

Slice adaptation
----------------

Slice offsets step toward zero mean and slice gains toward the all-slice mean
magnitude. Each slice sums its corrected samples and their magnitudes over a
window of 2^(``slice_win``+4) words, where ``slice_win`` is ``SLICE_WIN`` of
the active profile in acquisition and min(``SLICE_WIN`` + ``TRK_SLICE``, 15)
in tracking (adaptation stage 2), as for the coefficient loops, and at the end of the window every offset
and gain moves by at most one code in the direction of its sum, with a dead
zone and clamps (offset -128 .. +128 codes, gain 448 .. 576). After every gain
update the rounded mean deviation of the 32 gains from 512 is removed from all
of them, so that a stuck slice cannot pull the healthy slices to their clamp.
``SLICE_CTRL.OFFSET_FREEZE`` and ``SLICE_CTRL.GAIN_FREEZE`` stop the offset and
gain steps. The exact rules are in the Receive Front End Microarchitecture
document, section Slice adaptation rules.

The slice window of both reset profiles is long, because slice calibration
corrects static mismatch and has no need to be fast. On the reference channel
the noise of a slice mean over 2^10 words is about 0.45 ADC LSB, well above the
offset dead zone of 1/8 LSB, so a short window lets the offsets walk on noise
during acquisition and costs host SER after link-up.

Sequencer
---------

``nt_seq`` steps through signal detect, VGA, CDR acquisition, staged adaptation
(levels and main tap, then all taps and the DFE tap) and tracking. Every
waiting state has a timeout from the active profile and a retry count. A VGA
that has not settled by its timeout hands over to CDR acquisition and goes on
adapting there, so its steps are kept. CDR acquisition ends when the loop flag
of the lock detector is set. The first adaptation stage ends on its dwell, and
the lane enters tracking from the second only while the CDR reports lock,
with the eye open, after a window MSE at or below ``GUARD.MSE_LIMIT`` in that
stage, and once a window MSE has fallen by less than an eighth from the window
before it in that stage. ``o_link_up`` is high in tracking.

The sequencer watches the loop flag during the adaptation stages and the
reported lock in tracking. A set that does not fit the channel can leave the
eye closed at the settled phase until the FFE has adapted, so a closed eye
holds the lane in the second stage, where it keeps adapting, but never lets it
reach tracking. The second stage ends at its timeout, or earlier when its
adaptation stalls with the eye still closed and the window MSE no longer
falling, whatever its level. A stall counts and rolls back as the stage
timeout, and its limit and conditions are given in the nt_seq Start-up and
Recovery document, section Stage stall. In tracking a closed eye or a slip
clears lock, and the lane rolls back as for any loss of lock.

``o_link_up`` is low from the fourth cycle after the last counted cycle of a
lock window that is bad for either flag in tracking. The flags change in the
third cycle (section Lock detector) and the sequencer takes one more. With a
valid word in every cycle, the error samples of the ADC word presented on
``i_adc_data`` in cycle s are counted in cycle s + C, or s + C + 1 for the last
m symbols of the word, where C = ``RXFE_LATENCY`` + ``FFE_LATENCY`` +
``DFE_ERR_LATENCY`` + 2 = 16 is the depth to the DFE error stage (section
`Latency`_) plus the two cycles that ``nt_cdr`` takes to its update stage. The
second lock window that counts the word ends by cycle s + C + 2^(n+1), where
n = ``CDR_LOCK1.WIN`` + 4. A phase jump, frequency step or closed eye of the
channel that begins with the ADC word of cycle s therefore takes
``o_link_up`` low by cycle s + C + 2^(n+1) + 4 = s + 2^(n+1) + 20 whenever one
of the first two lock windows that count its words is bad. At the reset window
(n = 8) this is s + 532.

In tracking a candidate snapshot is captured every ``snap_interval`` x 256
cycles while lock holds and the MSE is below its limit. It is promoted to
last-good only after a clean period longer than the worst-case detection time of
the slowest health detector, which is two of its full windows plus any windows
its hysteresis needs, plus the pipeline depth. Any fault in that period
discards the candidate. Before the first promotion the last-good bank is the
committed bank, and a commit also copies the committed bank to last-good and
discards the candidate.

Loss of signal, loss of lock or divergence restores the last-good bank and
reacquires. After a loss of signal the restore is applied when signal detect
returns, and the CDR, VGA and adaptation are held while the lane waits. Loss of
lock reacquires from CDR acquisition and divergence from staged adaptation.
After ``SEQ_CTRL.MAX_ROLLBACK`` rollbacks in a row without settling in
tracking, the next rollback falls back to the committed bank with a zeroed
integrator, counts the event and starts again from signal detect. While the
preset search is active, a failed try at a preset loads the next preset in
place of its restore once the preset has had its tries, and a fallback also
loads it (section `Preset search`_). The lane
settles when it has been in tracking for one clean period in a row with no MSE
window above ``GUARD.MSE_LIMIT``. Reaching tracking alone does not end the
run of rollbacks, so a fault that recurs soon after every recovery ends in a
fallback.

The clean period is max(``snap_clean`` x 256, 2^(E+5) + 32) cycles, with E
the largest of ``MON_CTRL.MSE_WIN``, ``CDR_LOCK1.WIN`` and ``SIGDET.WIN``.
The 32 cycles are the pipeline allowance of the sequencer. It covers the
detection depth H = ``RXFE_LATENCY`` + ``FFE_LATENCY`` + 1 +
``DFE_ERR_LATENCY`` + 6 = 21, the cycles from an ADC word to the last health
flag that the word can change (the lock flags 5 cycles and the divergence flag
6 cycles after the last error sample of the word), and the design does not
build with an allowance below H.
While signal detect is low after a loss of signal, the CDR loop is disabled and
the VGA and slice adaptation are held, so no loss of lock is reported.
``CMD.CLR_CNT`` clears the rollback, fallback and timeout counts of
``SEQ_STATUS`` and ``CMD.SEQ_RESTART`` does not. The exact rules are in the
nt_seq Start-up and Recovery document, section Sequencer rules.

A ``CMD.SEQ_RESTART`` whose access phase is in cycle t puts the sequencer in
its first state (``SEQ_STATUS.STATE`` 1) from cycle t + 1 to t + 16. In these
16 cycles the CDR, the VGA, the slice adaptation and the coefficient
adaptation are all off and no snapshot command is issued, and from cycle t + 17
the lane starts again at signal detect. A snapshot command issued in cycle t
is applied at the end of cycle t, and an adaptation step decided in cycle t
lands at the end of cycle t + 1. No step, capture, promotion, restore or
fallback decided before the restart lands after cycle t + 1, and the candidate
pending at the restart is never promoted. Setting ``CTRL.SEQ_EN`` leads through
the same 16 cycles.

A rate change resets the sequencer in its lane reset cycle, and the
sequencer then starts as after a reset: with ``CTRL.SEQ_EN`` set it is in
RESET from the second cycle after the lane reset, and the candidate pending at
the change is never promoted.

With ``CTRL.SEQ_EN`` clear the sequencer stays idle, ``o_link_up`` is low, and
the CDR, adaptation and slice adaptation follow ``CTRL.CDR_EN``,
``CTRL.CDR_TRACK``, ``CTRL.ADAPT_EN`` and ``CTRL.SLICE_ADAPT_EN``.

Preset search
-------------

While the preset search is active, the sequencer steps the committed bank
through the presets in the order P0, P1, P2, P0 and so on, until the lane
settles in tracking. The search is active in a cycle in which the sequencer is
not idle, ``SEQ_CTRL.SEARCH_EN`` is set, the preset flag is set and the lane
has not settled in tracking (section `Sequencer`_) since the last reset, rate
change, ``CMD.SEQ_RESTART`` or rise of ``CTRL.SEQ_EN``. ``SEQ_STATUS.SEARCH``
shows it. The presets are those of the ladder of the rate in force, and a rate
change starts the search again from P0 of the new rate.

While the search is active, the decisions below are failed tries at the
preset in the committed bank:

- a CDR acquisition timeout;
- a rollback to CDR acquisition for a loss of the loop flag in STAGE0 or
  STAGE1, or a loss of lock in tracking before the lane settles;
- a rollback to STAGE0 for a divergence or a stage timeout, a stall
  included, in the stages or in tracking before the lane settles;
- a fit rejection in VGA or CDR acquisition (section `Fit check`_).

The rollback that follows a loss of signal is not a try, because it says
nothing about the preset. With T the count of tries at the preset and N =
max(``SEQ_CTRL.SEARCH_TRIES``, 1), a try with T + 1 >= N issues a preset load
in place of its restore, and any other try restores as usual and adds one to
T. A fallback decided while the search is active, whether a try or
not, issues a load in the same cycle, so the fallback loads the live bank with
the next preset. After either kind of load the lane starts again from signal
detect, with the rollback streak cleared and the divergence guard disarmed as
after a fallback. T is cleared at the end of every cycle with a load decision
and of every cycle in which the search is not active. When a try is also a
fallback, the clear of its load wins and T does not rise.

A try raises the rollback streak and T together, so the streak reaches
``SEQ_CTRL.MAX_ROLLBACK`` first when ``MAX_ROLLBACK`` < N - 1, and its
fallback then carries the load. A preset therefore gets exactly
min(N, ``MAX_ROLLBACK`` + 1) tries when no loss of signal falls between them.
A rollback after a loss of signal raises the streak but not T, so it
can bring the fallback, and the load, one try earlier.

Fit check
~~~~~~~~~

Every preset was solved at VGA code 32, and its VGA target is the mean ADC
magnitude of its class at that code. The VGA gain is linear in the code plus
one, so on a channel whose mean magnitude at code 32 is M, the VGA loop
settles near 33 T / M - 1 for a target T. A preset fits the channel when the
VGA settles near the VGA code of the preset. The codes reached on the channels
of the three classes are listed below.

.. table:: VGA code reached with the target of each preset

   =====  ============  ====  ====  ====
   Class  M at code 32  P0    P1    P2
   =====  ============  ====  ====  ====
   25 dB  26            32    41    59
   20 dB  33            25    32    46
   15 dB  47            17    22    32
   =====  ============  ====  ====  ====

The fit window reaches 5 codes below the VGA code of the committed bank and 7
codes above it (``PRESET_FIT_BELOW`` and ``PRESET_FIT_ABOVE`` of the preset
package, given per rate and equal in both rates). While the search is active and the fit check is on, a cycle in VGA
or CDR acquisition in which the live VGA code (``o_vga_code``) lies more than
5 codes below or more than 7 codes above the VGA code of the committed bank is
a fit rejection. It takes the place of the other rules of VGA and CDR
acquisition except a loss of signal, so it also decides ahead of the loop
flag. It is a rollback to VGA and a try, so by the rules above it loads the
next preset, or restores the preset and starts VGA again, or falls back with
a load. With N = 1 it loads the next preset at once, and the lane leaves the
rejected preset before its stages. A fit rejection is not a timeout.

With every preset at code 32, the window accepts codes 27 to 39, that is M
from 33 T / 40 to 33 T / 28. The ranges of mean magnitude that the presets
accept are listed below.

.. table:: Mean magnitude at code 32 accepted by each preset

   ======  ======  ============
   Preset  Target  M accepted
   ======  ======  ============
   P0      26      21.5 to 30.6
   P1      33      27.2 to 38.9
   P2      47      38.8 to 55.4
   ======  ======  ============

The ranges tile 21.5 to 55.4 LSB with no gap, and each channel of the table
above fits its own preset alone. P1 and P2 overlap by 0.1 LSB only. P0 on the
20 dB class, where the VGA settles at code 25 or 26, is rejected by one or two
codes.

The fit count F is the number of presets in a row whose last try was a fit
rejection. It rises by one at every load decided for a fit rejection, it is
cleared by every other try while F is below 3, and it is cleared at the end of
every cycle whose next state is IDLE or RESET. At F = 3, one full round of the
ladder, the fit check is off, and F holds until the search starts again, so
CDR acquisition and the stages decide the tries as they do without the check.
A channel that no preset fits therefore costs one round of fit rejections,
and the search never decides more than three loads in a row for fit
rejections. A load that a fallback after a loss of signal brings leaves F as
it is, so it can fall between them. The check does not act in
SIGDET, the stages, tracking or LOS, while the search is not active (after
the lane has settled, with ``SEARCH_EN`` clear or with a host set committed)
or while F = 3.

The VGA code moves by at most one code per adaptation window, so a fit
rejection comes after at least 6 windows of VGA adaptation on its preset. The
check acts up to the last cycle of CDR acquisition, so with the fast-acquire
profile and the reset values (window 256 cycles, VGA timeout 4,096 cycles and
CDR timeout 8,192 cycles) a fit rejection holds the lane for at most 12,290
cycles from the first VGA cycle of its preset to the first VGA cycle of the
next. These are the VGA and CDR cycles and the two SIGDET cycles of the load,
as for a try that ends in a CDR timeout.

The sequencer decides a load in cycle d, and ``nt_regs`` applies it in cycle
d + 1 (section `Presets`_), in which the state is already SIGDET. As after a
restore or fallback, the sequencer takes no decision in cycle d + 1, so with
signal detect high the lane is in VGA from cycle d + 3.

With the fast-acquire profile and the reset values, every try issues a load,
and a failed try holds the lane for at most 34,818 cycles from the first VGA
cycle of its preset to the first VGA cycle of the next, with signal detect
high throughout. The longest path reaches tracking and fails in the last cycle before
the lane would settle. Its parts are listed below.

.. table:: Longest failed try, fast-acquire profile and reset values

   ===============  ======  ==========================================================
   Part             Cycles  Limit
   ===============  ======  ==========================================================
   VGA              4,096   ``PROF_TIMEOUT[1].VGA`` x 256, then CDR acquisition
   CDR acquisition  8,192   ``PROF_TIMEOUT[1].CDR`` x 256, loop flag in the last cycle
   STAGE0           2,048   stage dwell, 8 adaptation windows of 256 cycles
   STAGE1           16,384  ``PROF_TIMEOUT[1].ADAPT`` x 256, done in the last cycle
   tracking         4,096   clean period, loss of lock in its last cycle
   SIGDET           2       the load cycle and the cycle after it
   total            34,818
   ===============  ======  ==========================================================

STAGE0 ends at its dwell on this path, because the guard is armed at the
latest 2,081 cycles after the load decision (a pipeline allowance of 32
cycles and two MSE windows of 1,024 cycles), long before STAGE0 begins. A path
that reaches STAGE0 sooner can stay there past its dwell until the guard is
armed, and still ends its try earlier. In tracking an MSE window above
``GUARD.MSE_LIMIT`` also raises the divergence flag, so a try in tracking ends
in a rollback rather than a fresh clean period. The other paths are shorter: a
CDR acquisition timeout or a fit rejection costs at most 12,290 cycles and a
STAGE1 timeout 30,722.

A load counts as neither a rollback nor a timeout of its own. A CDR or stage
timeout that ends the last try counts as a timeout (``SEQ_STATUS.TIMEOUTS``
and ``INT_STATUS.TIMEOUT``), and a fallback that steps the ladder counts as a
fallback (``SEQ_STATUS.FALLBACKS`` and ``INT_STATUS.FALLBACK``). A load in
place of a restore is not a restore, so it sets neither
``SEQ_STATUS.ROLLBACKS`` nor ``INT_STATUS.ROLLBACK``, and no load sets
``INT_STATUS.COMMIT_DONE``.

Once the lane has settled, the search stays off and the preset found stays in
the committed bank, so later faults restore and fall back to it as to any
committed set. A restart or a rise of ``CTRL.SEQ_EN`` starts the search again
from the preset in the committed bank, because neither changes the preset
index. A host commit ends the search until the next reset or rate change, and
``SEARCH_EN`` clear holds it off.

Bring-up
--------

The reset values bring a lane up on a channel of the 25, 20 or 15 dB class
with one host write to ``CTRL``: ``SEQ_EN`` set and ``PROFILE`` selecting the
profile for acquisition. ``CHK_EN`` and ``CHK_PAT`` may be set in the same
write to start the receive PRBS checker, which only observes the lane. The
sequencer then runs from signal detect to tracking and the preset search finds
a preset that fits the channel, so no other register needs a write. On another
channel, or in near-end loopback, the host commits a set that fits before it
enables the sequencer or the loopback. The host writes at bring-up are listed
below in order.

.. table:: Host writes at bring-up

   ======================  ============================================================
   Channel                 Writes
   ======================  ============================================================
   15 to 25 dB classes     ``CTRL``: ``SEQ_EN``, ``PROFILE`` (``CHK_EN``, ``CHK_PAT``)
   other channel           shadow bank with a set for the channel, ``CMD.COMMIT``,
                           ``ADAPT_CTRL`` with ``VGA_TARGET`` for the set, then
                           ``CTRL`` as for the 15 to 25 dB classes
   near-end loopback       shadow bank with the loopback set (section Banks),
                           ``CMD.COMMIT``, then ``CTRL.LOOPBACK`` with the transmit
                           source and decoder fields
   ======================  ============================================================

The VGA loop holds the mean magnitude of the corrected ADC samples at the VGA
target in force, whatever VGA code the committed set carries. A set for a
channel fits the signal only at the amplitude it was computed for, so each
preset carries its own target, and a host that commits its own set writes
``VGA_TARGET`` as the mean ADC magnitude of that channel at the set's VGA and
CTLE codes, rounded to a whole LSB, before it sets ``CTRL.SEQ_EN``. Left at 26
on a 15 dB channel, where the magnitude at code 32 is about 45 LSB, the loop
would lower the VGA code to about 18 and shrink the signal by 40 %, so the
outer symbols would fall inside the slicer thresholds of the set and the lane
would not hold lock. The fit check of the preset search rejects such a preset
before its stages (section `Fit check`_).

A preset that does not fit the channel can still bring the lane up. The
sequencer reaches tracking only once the eye is open and the window MSE has
stopped falling, so such a lane either comes up with its adaptation settled or
stays in acquisition and retries, and it never reports link-up while its eye
is closed. Where the slip detector cannot pull a frequency offset in with a
preset, its CDR acquisition times out and the search moves on to the next.

The time to bring a lane up depends on the place of its class in the ladder.
Every bound below is counted from v0, the first VGA cycle on P0, which is
cycle t + 19 for a ``CTRL`` write whose access phase is in cycle t and signal
detect high. The bounds hold with signal detect high throughout, with the
fast-acquire profile and the reset values, on a channel of the class on
which every preset ahead leaves from VGA or CDR acquisition, by a fit
rejection or a CDR acquisition timeout. On the channels of the table of
section `Fit check`_ the check rejects them, and where an open loop at a
frequency offset keeps the code of a preset ahead inside the window, that
preset leaves at its CDR timeout when its loop cannot acquire. The bounds are
derived as follows:

- Each preset ahead holds the lane for at most 12,290 cycles, the longest fit
  rejection and the longest try that ends in a CDR timeout (section `Fit
  check`_), so the class preset is in VGA by v0 plus 12,290 cycles per preset
  ahead.
- Lock, MSE settled within 0.5 dB of its final value and link-up each come
  within 20,000 cycles of the first VGA cycle on the class preset. This is the
  cold-start target of the requirements, counted from the start of the
  acquisition on the class preset, and it applies to a lane whose first try at
  that preset succeeds.
- The search ends when the lane settles, one clean period of 4,096 cycles
  after link-up with no fault in tracking, so ``SEQ_STATUS.SEARCH`` is clear
  from the link-up bound plus 4,096.

The bounds hold for the bring-up that follows a reset or a rate change, and a
later restart (``CMD.SEQ_RESTART`` or a new rise of ``CTRL.SEQ_EN``), which
keeps the adapted banks and the integrator, has no bound of its own.
The bounds of the 25 dB class are listed below.

.. table:: Bring-up bounds, 25 dB class (P0, no preset ahead)

   =====================  =============  ===============================
   Event                  At the latest  Derivation
   =====================  =============  ===============================
   first VGA cycle on P0  v0             first preset of the ladder
   CDR lock               v0 + 20,000    first VGA cycle on P0 + 20,000
   MSE settled            v0 + 20,000    first VGA cycle on P0 + 20,000
   link-up                v0 + 20,000    first VGA cycle on P0 + 20,000
   search ended           v0 + 24,096    link-up + 4,096
   =====================  =============  ===============================

The bounds of the 20 dB class are listed below.

.. table:: Bring-up bounds, 20 dB class (P1, P0 ahead)

   =====================  =============  ===============================
   Event                  At the latest  Derivation
   =====================  =============  ===============================
   first VGA cycle on P1  v0 + 12,290    P0 held 12,290
   CDR lock               v0 + 32,290    first VGA cycle on P1 + 20,000
   MSE settled            v0 + 32,290    first VGA cycle on P1 + 20,000
   link-up                v0 + 32,290    first VGA cycle on P1 + 20,000
   search ended           v0 + 36,386    link-up + 4,096
   =====================  =============  ===============================

The bounds of the 15 dB class are listed below.

.. table:: Bring-up bounds, 15 dB class (P2, P0 and P1 ahead)

   =====================  =============  ===============================
   Event                  At the latest  Derivation
   =====================  =============  ===============================
   first VGA cycle on P2  v0 + 24,580    P0 and P1 held 12,290 each
   CDR lock               v0 + 44,580    first VGA cycle on P2 + 20,000
   MSE settled            v0 + 44,580    first VGA cycle on P2 + 20,000
   link-up                v0 + 44,580    first VGA cycle on P2 + 20,000
   search ended           v0 + 48,676    link-up + 4,096
   =====================  =============  ===============================

The tables hold for a lane whose first try at its class preset succeeds. A
25 dB lane whose first try at P0 fails is loaded with P1 and P2, which the
fit check rejects on the 25 dB channel of the table of section `Fit check`_,
and it is in VGA on P0 again at the latest in cycle v0 + 59,398 (one longest
failed try and two holds of 12,290 cycles), so it misses the 20,000 cycles.
This holds when P1 and P2 leave from VGA or CDR acquisition, and a preset
whose loop flag rises first holds the lane for up to one failed try of 34,818
cycles instead. ``SEARCH_TRIES`` resets to 1 all the same, for the reason
given in the nt_seq Start-up and Recovery document, section Fit check and
second try. A lane that comes up on a preset ahead of its own class, which
the fit check allows only where the VGA stays within the fit window of that
preset through VGA and CDR acquisition, is held to the bounds of its own
class.

On a channel where a preset ahead reaches its loop flag and then fails, that
preset holds the lane for at most one failed try of 34,818 cycles in place of
12,290, so the class preset is in VGA by v0 + 34,818 for the 20 dB class and
v0 + 69,636 for the 15 dB class. On a channel that no preset fits, the three
presets are rejected by v0 + 36,870 at the latest, the lane is back on P0 with
the fit check off, and each preset from there is held for at most one failed
try of 34,818 cycles.

Monitors
--------

The MSE estimator keeps the window size it started with until the window
ends, so a large ``MON_CTRL.MSE_WIN`` (2^19 cycles at 15) delays the guard and
the sequencer's stage exits by up to one such window even after the field is
lowered. The MSE estimator squares min(abs(e), 255) for the first Q symbols of
every valid error word, Q = 128 in R106 and 256 in R212, sums over windows of
2^(``MON_CTRL.MSE_WIN``+4) cycles starting with the first valid word, and
reports floor(S / 2^(MSE_WIN+4+log2 Q)) in FFE output LSB squared in ``MSE``,
so the MSE has the same per-symbol scale in both rates. The exact rules are in
the MSE Estimator document, section MSE estimator rules.

The monitors work on the A active symbols of each word (section `Decoder`_),
and the inactive symbols have no effect on them. Every count of bits, symbols,
bursts or words is a raw count of active ones. The windows and timeouts of the
monitors are counted in cycles or words and are the same in both rates, and no
threshold of the monitors is compared with a sum over the symbols of a word.

A symbol is in error when either of its bits differs from the PRBS checker's
prediction. The burst stream is the active symbols of valid words in order. A word
counted under the checker's counting rule enters with its errors, and any other
valid word enters as clean symbols. A burst is a maximal run of erroneous
symbols, recorded by the word that holds the clean symbol ending it. Length l
adds one to ``BURST[l-1]`` for l up to 15 and to ``BURST[15]`` otherwise. The
bursts of a word presented in cycle t are included from cycle t + 4, and
``CMD.CLR_CNT`` in cycle c discards the words up to c - 3.

``SNR`` is 65535 if the MSE is 0 and otherwise max(0, rnd(12330 D / 2^16)) with
D = LOG(S) - LOG(MSE) - 512, where S is the sum of the squared levels of the
live bank in the first cycle in which ``MSE`` holds the new window's value, and
LOG(x) = 256 p + round(256 log2(1 + m / 128)) with p
the leading-one position of x and m its next 7 bits, and LOG(0) = 0. It is
updated 6 cycles after the MSE.

With ``CTRL.EYE_EN`` set, windows of 2^(``MON_CTRL.EYE_DWELL``+4) cycles dwell
on bins 0, 1, ..., 63, 0 and so on. A window counts the active symbols of the
valid FFE words in its bin. Bin b covers FFE outputs -512 + 16 b to
-497 + 16 b, and a window's count is stored 3 cycles after its last cycle.
``CTRL.EYE_EN`` low restarts the scan at bin 0 and keeps the table.
``CMD.CLR_CNT`` clears the table, drops windows not yet stored and restarts the
scan at bin 0. The exact rules of the three monitors are in the nt_mon Lane
Monitors document.

The PRBS checker works on the 2A active host receive bits of valid words (320
in R106, 640 in R212), and a host word is presented to the checker in the cycle
in which it is on ``o_rx_data`` with ``o_rx_valid`` high. It uses the pattern of ``CTRL.CHK_PAT``, enabled by ``CTRL.CHK_EN`` and reseeded by
``CMD.CHK_RESEED``, with ``CHK_CTRL.LIMIT`` as its limit.

Each valid word is compared with the word predicted from the state with the
pattern of ``CTRL.CHK_PAT`` in the same cycle. A word is clean when all its bits
match the prediction and erroneous otherwise. The checker keeps a seed flag, a
clean-word count C while unlocked, and a window position and an erroneous-word
count E while locked. In every cycle the first of the following rules that
applies is used:

1. ``CTRL.CHK_EN`` low or ``CMD.CHK_RESEED`` high. The checker becomes unseeded and
   unlocked, and C, the window position and E are cleared. The word of the
   cycle is ignored and not counted, and no loss-of-lock pulse is given.
2. The host word is not valid. Nothing changes.
3. Unlocked. The state is loaded with the last 31 received active bits of the
   word (bits 2A-31 to 2A-1).
   The checker becomes seeded, unless the bits that the pattern uses (the last
   15 for PRBS-15, all 31 for PRBS-31) are all zero, in which case it becomes
   unseeded. If it was seeded before the word and the word is clean, C rises by
   one, and when C reaches 4 the lock is set and C, the window position and E
   are cleared. Otherwise C is cleared. Nothing is counted.
4. Locked. The word is counted (see below). With E' = E + 1 for
   an erroneous word and E' = E otherwise, E' > ``CHK_CTRL.LIMIT`` clears the lock,
   gives a loss-of-lock pulse and loads the state and the seed flag from the
   word as in rule 3, with C = 0. Otherwise the state takes the last 31
   predicted active bits, E takes E', and after the 16th word of the window the
   window restarts with E = 0.

Clean, erroneous and the prediction refer to the active bits alone. The lock
streak and E count words, so ``CHK_CTRL.LIMIT`` has the same meaning in both
rates.

After a reset, an enable or a reseed the first valid word seeds the checker,
the next four valid words must all be clean, the lock is set by the fifth, and
counting starts with the sixth. An error while unlocked reseeds the checker
from that word at once. The word that causes a loss of lock is counted. With
``CHK_CTRL.LIMIT`` = 15 a loss of lock needs all 16 words of a window to be
erroneous. An all-zero stream never locks the checker, because a zero seed is
refused. A change of ``CTRL.CHK_PAT`` while locked normally leads
to a loss of lock and a new seed with the new pattern.

``STATUS.CHK_LOCK`` and ``INT_STATUS.CHK_LOL`` reflect a word presented to the
checker in cycle t from cycle t + 1.

A word is counted when it is valid, ``CTRL.CHK_EN`` is high, ``CMD.CHK_RESEED`` is low
and the lock is high in the cycle in which it is presented. A counted word
adds its number of mismatched active bits (0 to 2A) to ``CHK_ERR_BITS`` and one
to ``CHK_ERR_WORDS`` if that number is not zero. Both counters saturate at
2^32 - 1.

The count of a word presented in cycle t is included in the outputs from cycle
t + 3. ``CMD.CLR_CNT`` in cycle c clears both counters at the end of the cycle, so the
words presented up to cycle c - 2 are discarded and the words from cycle c - 1
on are counted.


Latency
=======

Latency is counted in cycles from the cycle in which a word is presented at an
input port to the cycle in which it is at the output port. The budget below
gives the worst symbol of a word, from the symbol's main-cursor sample at
``i_adc_data`` to its bits at ``o_rx_data``. The FFE column includes the cycle
that the last m symbols of a word spend in the next FFE word.

.. table:: Receive latency

   =========  =====  =====  ========  ===  =====  =====
   Mode       rxfe   ffe    detector  dec  Total  Limit
   =========  =====  =====  ========  ===  =====  =====
   DFE        3      6 + 1  4         1    15     16
   MLSE       3      6 + 1  10        1    21     22
   =========  =====  =====  ========  ===  =====  =====

A symbol whose main-cursor sample is sample i of the ADC word presented in cycle
t reaches the host port in cycle t + 14 in DFE mode and t + 20 in MLSE mode if
i + m < A, with A the active symbol count of the rate (160 in R106, 320 in
R212), and one cycle later otherwise. The latency is the same in both rates.
On the transmit path a host word taken in cycle t is on ``o_dac_data`` in
cycle t + 3 in both rates (``TX_LATENCY`` of the package ``nt_pkg``).

The detector depths (DFE decisions 4, DFE errors 5, MLSE 10 from the FFE
output) are the constants ``DFE_LATENCY``, ``DFE_ERR_LATENCY`` and
``MLSE_LATENCY`` of the package ``nt_pkg``. Every cycle count of this
specification that runs through a detector is derived from them: the seam
length D (section `Detector mode change`_), the error delay and settle count
of the Adaptation Unit document, the lock bounds of section `Sequencer`_ and
the pipeline depth of the clean period.


Register map
============

Registers are 32 bits wide on word addresses. Unlisted bits read as zero and
ignore writes. A write whose access phase is in cycle t acts from cycle t + 1,
except ``CTRL.RATE``, which acts through a rate change (section
`Rate change`_):
``nt_tx`` applies TX_SRC, TX_PRECODE and the FIR taps to every word taken from
cycle t + 1, and a DAC word uses the settings of the cycle in which its word was
taken. ``nt_rxfe`` applies LOOPBACK to words presented from cycle t + 1, and
``nt_dec`` applies RX_INVERT and RX_PRECODE to words that it decodes from cycle
t + 1. The access types are RW (read and write), RO (read only, a write
gives PSLVERR), WO (write only, reads as zero) and W1C (write one to clear). The
C register header ``sw/nt_regs.h`` gives every address and field.

.. table:: Register summary

   ===============  ================  ======  ========================================
   Address          Name              Access  Function
   ===============  ================  ======  ========================================
   0x000            ID                RO      0x4E54_0100
   0x004            CTRL              RW      lane control
   0x008            CMD               WO      commands
   0x00C            STATUS            RO      live status
   0x010            INT_STATUS        W1C     sticky events
   0x014            INT_ENABLE        RW      interrupt enables
   0x018            TX_FIR            RW      transmit FIR taps
   0x01C            SIGDET            RW      signal detect window and thresholds
   0x020            ADC_SAT_CNT       RO      ADC rail samples
   0x024            TX_UNDERRUN_CNT   RO      host words missing
   0x028            SLICE_CTRL        RW      slice adaptation
   0x030 + 0x10 p   PROF_CDR[p]       RW      loop gains and slip detector of profile p
   0x034 + 0x10 p   PROF_ADAPT[p]     RW      adaptation windows of profile p
   0x038 + 0x10 p   PROF_TIMEOUT[p]   RW      sequencer timeouts of profile p
   0x03C + 0x10 p   PROF_SNAP[p]      RW      snapshot timing of profile p
   0x050            CDR_LOCK0         RW      lock thresholds
   0x054            CDR_LOCK1         RW      lock window
   0x058            CDR_STATUS        RO      PI code and lock
   0x05C            CDR_INTEG         RO      frequency integrator
   0x060            ADAPT_FREEZE      RW      per-coefficient freeze mask
   0x064            ADAPT_CTRL        RW      adaptation control
   0x068            GUARD             RW      divergence guard limits
   0x06C            SEQ_CTRL          RW      sequencer control
   0x070            SEQ_STATUS        RO      sequencer state and counts
   0x080            MON_CTRL          RW      monitor control
   0x084            MSE               RO      mean squared error
   0x088            SNR               RO      SNR estimate
   0x08C            CHK_STATUS        RO      PRBS checker status
   0x090            CHK_ERR_BITS      RO      PRBS bit errors
   0x094            CHK_ERR_WORDS     RO      PRBS word errors
   0x098            CHK_CTRL          RW      PRBS checker control
   0x0A4            CDR_EYE           RW      eye test of the CDR lock detector
   0x0A8 + 4 p      PROF_CDR212[p]    RW      R212 loop gains and slip detector of profile p
   0x100 - 0x17C    SHADOW            RW      shadow bank
   0x180 - 0x1FC    LIVE              RO      live bank
   0x200 - 0x27C    COMMITTED         RO      committed bank
   0x280 - 0x2FC    LASTGOOD          RO      last-good bank
   0x400 - 0x47C    SLICE[0..31]      RW      live slice offset and gain
   0x480 - 0x4FC    SLICE_LG[0..31]   RO      last-good slice offset and gain
   0x600 - 0x6FC    EYE[0..63]        RO      eye scanner counts
   0x700 - 0x73C    BURST[0..15]      RO      error-burst histogram
   ===============  ================  ======  ========================================

Control and status
------------------

The fields of the control and status registers are listed below.

.. table:: CTRL (0x004, RW, reset 0)

   =====  ==================  ==========================================================
   Bits   Field               Function
   =====  ==================  ==========================================================
   0      LOOPBACK            receive input from the DAC word
   1      RX_PRECODE          1/(1+D) decoding in ``nt_dec``
   2      RX_INVERT           receive polarity inversion
   3      TX_PRECODE          transmit precoder
   5:4    TX_SRC              0 host, 1 PRBS-15, 2 PRBS-31, 3 zero
   6      CHK_PAT             checker pattern, 0 PRBS-15, 1 PRBS-31
   7      CHK_EN              PRBS checker enable
   8      PROFILE             0 normal, 1 fast-acquire
   9      SEQ_EN              sequencer enable
   10     CDR_EN              CDR loop enable while the sequencer is disabled
   11     CDR_TRACK           track gains while the sequencer is disabled
   12     ADAPT_EN            adaptation enable while the sequencer is disabled
   13     SLICE_ADAPT_EN      slice adaptation enable while the sequencer is disabled
   14     EYE_EN              eye scanner enable
   15     RATE                requested rate, 0 R106, 1 R212
   =====  ==================  ==========================================================

The command bits are listed below.

.. table:: CMD (0x008, WO)

   =====  ==================  ==========================================================
   Bits   Field               Function
   =====  ==================  ==========================================================
   0      COMMIT              copy the shadow bank to the committed and live banks
   1      SEQ_RESTART         return the sequencer to its first state
   2      CLR_CNT             clear every event counter and histogram
   3      CHK_RESEED          reseed the PRBS checker
   =====  ==================  ==========================================================

The status fields are listed below.

.. table:: STATUS (0x00C, RO)

   =====  ==================  ==========================================================
   Bits   Field               Function
   =====  ==================  ==========================================================
   0      SIG_DET             signal detect flag
   1      CDR_LOCK            CDR lock
   2      LINK_UP             sequencer in tracking
   3      COMMIT_PEND         a commit is held behind a restore, fallback or rate change
   4      CHK_LOCK            PRBS checker locked
   5      DIVERGED            divergence guard flag
   6      RATE                rate in force, 0 R106, 1 R212, reset 0
   7      RATE_CHANGE         a rate change is in progress (cycles s + 1 to s + 5)
   11:8   SEQ_STATE           sequencer state
   =====  ==================  ==========================================================

In every cycle ``STATUS.CDR_LOCK`` equals bit 8 of ``CDR_STATUS``,
``STATUS.CHK_LOCK`` equals bit 0 of ``CHK_STATUS`` and ``STATUS.SEQ_STATE``
equals ``SEQ_STATUS.STATE``.

The interrupt sources are listed below.

.. table:: INT_STATUS (0x010, W1C) and INT_ENABLE (0x014, RW), reset 0

   =====  ==================  ==========================================================
   Bits   Field               Event
   =====  ==================  ==========================================================
   0      COMMIT_DONE         a host commit was applied, never a preset load
   1      LOS                 signal detect fell
   2      LOL                 CDR lost lock
   3      DIVERGE             divergence guard fired
   4      ROLLBACK            last-good bank restored
   5      FALLBACK            committed bank restored after repeated rollbacks
   6      TIMEOUT             a sequencer state timed out
   7      TX_UNDERRUN         host source selected and no word offered
   8      CHK_LOL             PRBS checker lost lock
   9      LINK_UP             sequencer entered tracking
   10     ADC_SAT             ADC samples at a rail
   =====  ==================  ==========================================================

A bit whose event is a change of a ``STATUS`` flag (LOS, LOL, DIVERGE and
LINK_UP) is set at the end of the first cycle in which the flag shows the
change, so a read returns it one cycle after the flag.

The transmit FIR fields are listed below.

.. table:: TX_FIR (0x018, RW)

   =====  ==================  =======  =============================================
   Bits   Field               Reset    Function
   =====  ==================  =======  =============================================
   5:0    PRE                 0        pre-cursor tap, s6
   13:8   MAIN                21       main tap, s6
   21:16  POST1               0        first post-cursor tap, s6
   29:24  POST2               0        second post-cursor tap, s6
   =====  ==================  =======  =============================================

The signal-detect fields are listed below.

.. table:: SIGDET (0x01C, RW)

   =====  ==================  =======  =============================================
   Bits   Field               Reset    Function
   =====  ==================  =======  =============================================
   3:0    WIN                 4        window 2^(WIN+4) cycles
   15:8   ON                  16       set threshold, mean magnitude in ADC LSB
   23:16  OFF                 8        clear threshold, mean magnitude in ADC LSB
   =====  ==================  =======  =============================================

``ADC_SAT_CNT`` (0x020) and ``TX_UNDERRUN_CNT`` (0x024) are 32-bit saturating
counters, cleared by ``CMD.CLR_CNT``. ``SLICE_CTRL`` (0x028, RW, reset 0) holds
OFFSET_FREEZE in bit 0 and GAIN_FREEZE in bit 1, which stop the slice offset and
gain adaptation.

Clock recovery registers
------------------------

Profile p (0 normal, 1 fast-acquire) has four registers, PROF_CDR[p],
PROF_ADAPT[p], PROF_TIMEOUT[p] and PROF_SNAP[p], in that order from
0x030 + 0x10 p, and a fifth, PROF_CDR212[p] at 0x0A8 + 4 p. PROF_CDR212[p]
has the fields of PROF_CDR[p] and holds the loop gains of profile p in R212.
``nt_cdr`` receives the CDR fields of the selected profile from PROF_CDR[p] in
R106 and from PROF_CDR212[p] in R212, switching with the rate in force. The
fields are listed below.

.. table:: Profile registers

   ===============  =====  ==============  =====================  ================================
   Register         Bits   Field           Reset (normal, fast)   Function
   ===============  =====  ==============  =====================  ================================
   PROF_CDR[p]      4:0    KP_ACQ          14, 15                 acquire proportional gain
   PROF_CDR[p]      7:5    FD_STEP         3, 4                   slip step 2^(17+n), 0 off
   PROF_CDR[p]      12:8   KI_ACQ          6, 8                   acquire integral gain
   PROF_CDR[p]      15:13  FD_THR          4, 4                   slip threshold 8 n
   PROF_CDR[p]      20:16  KP_TRK          10, 12                 track proportional gain
   PROF_CDR[p]      28:24  KI_TRK          2, 4                   track integral gain
   PROF_CDR212[p]   4:0    KP_ACQ          12, 13                 acquire proportional gain, R212
   PROF_CDR212[p]   7:5    FD_STEP         3, 4                   slip step 2^(17+n), 0 off, R212
   PROF_CDR212[p]   12:8   KI_ACQ          4, 6                   acquire integral gain, R212
   PROF_CDR212[p]   15:13  FD_THR          4, 4                   slip threshold 16 n, R212
   PROF_CDR212[p]   20:16  KP_TRK          8, 10                  track proportional gain, R212
   PROF_CDR212[p]   28:24  KI_TRK          0, 2                   track integral gain, R212
   PROF_ADAPT[p]    3:0    WIN             6, 4                   adaptation window 2^(WIN+4) words
   PROF_ADAPT[p]    15:8   DEAD_ZONE       8, 8                   correlation dead zone
   PROF_ADAPT[p]    19:16  SLICE_WIN       8, 10                  slice window 2^(SLICE_WIN+4)
   PROF_ADAPT[p]    22:20  TRK_WIN         0, 2                   tracking window added to WIN
   PROF_ADAPT[p]    26:24  TRK_DZ          1, 1                   tracking dead zone shift
   PROF_ADAPT[p]    30:28  TRK_SLICE       2, 4                   tracking slice window added to SLICE_WIN
   PROF_TIMEOUT[p]  7:0    SD              64, 32                 signal detect, x 256 cycles
   PROF_TIMEOUT[p]  15:8   VGA             32, 16                 VGA, x 256 cycles
   PROF_TIMEOUT[p]  23:16  CDR             64, 32                 CDR acquisition, x 256 cycles
   PROF_TIMEOUT[p]  31:24  ADAPT           128, 64                staged adaptation, x 256 cycles
   PROF_SNAP[p]     7:0    INTERVAL        16, 8                  candidate interval, x 256 cycles
   PROF_SNAP[p]     15:8   CLEAN           32, 16                 clean period, x 256 cycles
   ===============  =====  ==============  =====================  ================================

The lock detector thresholds are listed below.

.. table:: CDR_LOCK0 (0x050), CDR_LOCK1 (0x054) and CDR_EYE (0x0A4), RW

   ==========  =====  ==============  =======  ========================================
   Register    Bits   Field           Reset    Function
   ==========  =====  ==============  =======  ========================================
   CDR_LOCK0   7:0    BAL_LOCK        16       largest balance of a good window
   CDR_LOCK0   15:8   BAL_UNLOCK      32       smallest balance of a bad window
   CDR_LOCK0   23:16  MOV_LOCK        16       largest movement of a good window
   CDR_LOCK0   31:24  MOV_UNLOCK      128      smallest movement of a bad window
   CDR_LOCK1   3:0    WIN             4        window 2^(WIN+4) cycles
   CDR_EYE     7:0    THR             40       wide error sample threshold, 0 no eye test
   CDR_EYE     15:8   LOCK            32       largest wide share of a good window
   CDR_EYE     23:16  UNLOCK          64       smallest wide share of a bad window
   ==========  =====  ==============  =======  ========================================

``CDR_STATUS`` (0x058) holds the PI code in bits 6:0 and the lock flag in bit 8,
the same as ``STATUS.CDR_LOCK``.
``CDR_INTEG`` (0x05C) holds the integrator I sign-extended to 32 bits.

Adaptation, sequencer and monitor registers
-------------------------------------------

The fields of the adaptation, sequencer and monitor registers are listed below.

.. table:: Adaptation, sequencer and monitor fields

   ==============  =====  ==============  =======  ==========================================
   Register        Bits   Field           Reset    Function
   ==============  =====  ==============  =======  ==========================================
   ADAPT_FREEZE    23:0   TAP             0        freeze FFE tap k (bit k)
   ADAPT_FREEZE    24     H1              0        freeze h1
   ADAPT_FREEZE    25     A               0        freeze a
   ADAPT_FREEZE    26     LEVELS          0        freeze the four levels
   ADAPT_FREEZE    27     VGA             0        freeze the VGA code
   ADAPT_FREEZE    28     H2              0        freeze h2
   ADAPT_CTRL      0      MAIN_EN         0        adapt the main-cursor tap
   ADAPT_CTRL      15:8   VGA_TARGET      26       VGA target, ADC LSB, with the preset flag clear
   GUARD           15:0   MSE_LIMIT       4096     divergence MSE limit
   GUARD           25:16  MIN_SPACING     32       smallest adjacent level spacing
   SEQ_CTRL        3:0    MAX_ROLLBACK    4        rollbacks before fallback
   SEQ_CTRL        4      SEARCH_EN       1        preset search enable
   SEQ_CTRL        9:8    SEARCH_TRIES    1        failed tries per preset, 0 as 1
   SEQ_STATUS      3:0    STATE           0        sequencer state
   SEQ_STATUS      5:4    PRESET          0        preset index i
   SEQ_STATUS      6      SEARCH          0        preset search active
   SEQ_STATUS      7      PRESET_FLAG     1        committed bank holds preset i
   SEQ_STATUS      15:8   ROLLBACKS       0        rollback count, saturating
   SEQ_STATUS      23:16  FALLBACKS       0        fallback count, saturating
   SEQ_STATUS      31:24  TIMEOUTS        0        timeout count, saturating
   MON_CTRL        3:0    MSE_WIN         6        MSE window 2^(MSE_WIN+4) cycles
   MON_CTRL        11:8   EYE_DWELL       4        eye dwell 2^(EYE_DWELL+4) cycles
   CHK_CTRL        3:0    LIMIT           4        erroneous words per 16 before reseed
   ==============  =====  ==============  =======  ==========================================

``MSE`` (0x084) is the mean squared error of the last closed window in FFE
output LSB squared, 16 bits. ``SNR`` (0x088) is the SNR estimate in 1/16 dB, unsigned 16 bits in bits 15:0.
``CHK_STATUS`` (0x08C) holds the lock flag in bit 0. ``CHK_ERR_BITS`` (0x090) and
``CHK_ERR_WORDS`` (0x094) are 32-bit saturating counters cleared by
``CMD.CLR_CNT``.

Coefficient banks
-----------------

The four coefficient banks share one layout of 32 registers at their base
address, listed below. SHADOW is RW. LIVE, COMMITTED and LASTGOOD are RO. A
read of the LIVE bank is not atomic across registers while adaptation runs.

.. table:: Bank layout (offset from the bank base)

   ===============  ===========  =====  ==============  ==================================
   Offset           Register     Bits   Field           Format
   ===============  ===========  =====  ==============  ==================================
   0x00 + 4k        FFE_TAP[k]   9:0    FFE_TAP[k]      s10.7, k = 0 .. 23
   0x60             DFE          9:0    H1              s10
   0x60             DFE          25:16  H2              s10
   0x64             A            7:0    A               u8.8
   0x68 + 4q        LEVEL[q]     9:0    LEVEL[q]        s10, q = 0 .. 3
   0x78             ANALOG       5:0    VGA             u6
   0x78             ANALOG       11:8   CTLE            u4
   0x7C             CFG          2:0    MAIN_POS        0 .. 7
   0x7C             CFG          8      MODE            0 DFE, 1 MLSE
   ===============  ===========  =====  ==============  ==================================

Slice registers
---------------

``SLICE[s]`` (0x400 + 4s, RW) holds the live offset of slice s in bits 9:0
(s10.2, reset 0) and its gain in bits 25:16 (u10.9, reset 512). A write loads the
offset if byte lane 0 or 1 is strobed and the gain if lane 2 or 3 is strobed.
Unstrobed bits of a written field keep the live value, and a field that is not
written keeps its hardware update of that cycle. A write whose access phase is
in cycle t corrects the ADC words presented on ``i_adc_data`` from cycle t on,
and the background adaptation continues from the written value. In reduced
configurations the SLICE registers at index N_SLICE and above are unmapped.
``SLICE_LG[s]`` (0x480 + 4s, RO) holds the last-good copy in the same layout.

Tables
------

``EYE[b]`` (0x600 + 4b, RO) is the count of eye bin b from the last completed
dwell window on that bin. ``BURST[l]`` (0x700 + 4l, RO) counts error bursts of length l + 1, with
bursts of 16 or more in ``BURST[15]``.


Internal interfaces
===================

Datapath units pass a word, its valid bit and its coefficient set. A unit that
outputs a word in cycle t + 1 drives the set of that word on ``o_coef_next`` in
cycle t, so that the next unit can register values derived from the set
(thresholds, feedback values, expected values, tap multiples) in step with the
word. Each unit registers ``i_coef_next`` in every cycle, reset included, and uses
it with the word that arrives in the following cycle, so the set offered in the
last reset cycle is the set of a word presented in the first cycle after reset.
``o_dec_mode`` of ``nt_lbdfe`` and ``o_mode`` of ``nt_mlse`` read as DFE mode in
every cycle in which their valid bit is low.

.. table:: Datapath unit ports (beyond i_clk and i_rst_n)

   ===========  ===============================================================================
   Unit         Ports
   ===========  ===============================================================================
   nt_rxfe      i_adc_word, i_dac_word, i_loopback, i_live_coef, o_word, o_valid, o_coef_next
   nt_ffe       i_word, i_valid, i_coef_next, o_y, o_valid, o_coef_next
   nt_lbdfe     i_y, i_valid, i_coef_next, o_dec, o_dec_valid, o_dec_mode, o_err, o_err_dec,
                o_err_y, o_err_valid, o_err_coef
   nt_mlse      i_y, i_valid, i_coef_next, o_dec, o_valid, o_mode
   nt_dec       i_dfe_dec, i_dfe_valid, i_dfe_mode, i_mlse_dec, i_mlse_valid, i_mlse_mode,
                i_invert, i_precode, o_bits, o_valid, o_seam
   nt_tx        i_tx_data, i_tx_valid, o_tx_ready, i_src, i_precode, i_fir_pre, i_fir_main,
                i_fir_post1, i_fir_post2, i_clr_cnt, o_dac_word, o_underrun, o_underrun_cnt
   ===========  ===============================================================================

Words are packed arrays indexed by symbol (``sample_t [N_SYM-1:0]``,
``ffe_out_t [N_SYM-1:0]``, ``sym_t [N_SYM-1:0]``, ``err_t [N_SYM-1:0]``). The
error stage of ``nt_lbdfe`` outputs, one cycle after the decisions, the errors
with their decisions, FFE outputs and set.
