.. ============================================================================
.. implementation.rst : synthesis, layout and netlist checks
.. ============================================================================

==============================
Nitre-DSP Implementation
==============================

.. sectnum::

Design
======

The lane is implemented in the ASAP7 PDK at 332.03 MHz (3011.8 ps), its only
clock. Every unit is synthesized and timed on its own at full size, and the
top level's own logic is timed with the units as black boxes. A flattened
top level at a reduced word of 32 symbols is synthesized for the netlist
checks and times the paths between units. Every unit is laid out on its own
with the stock OpenROAD flow, at full size where it has fewer than about
40,000 cells and at a reduced word otherwise.

The clock is never relaxed. A path that fails is fixed in the RTL, and the
only timing exceptions are those listed in the constraint files, each with its
reason.

Synthesis
=========

Method
------

``make synth`` runs Yosys with its slang front end on every unit, one at a
time, and then on the top level with the units as black boxes. Each run is
flattened and mapped by ABC to the ASAP7 RVT slow-corner (SS) NLDM libraries,
without the smallest drive strengths, scan flops and clock gates. ABC buffers
every net with more than 16 loads, flop outputs and ports included, and sizes
the gates for the clock period. OpenSTA then times the netlist at the slow
corner with the constraints below, which are in ``syn/nt.sdc``.

.. table:: Synthesis constraints

   =========================  ==========  ================================================
   Constraint                 Value       Reason
   =========================  ==========  ================================================
   clock period               3011.8 ps   53.125 GBd divided by 160
   clock uncertainty          50 ps       jitter and clock tree variation
   input and output delay     300 ps      a tenth of the cycle for the neighbouring unit
   input driving cell         BUFx2       a buffered unit output
   output load                2 fF        a short wire and a few gate inputs
   ``i_rst_n``                false path  unbuffered before placement
   =========================  ==========  ================================================

The timing is taken before placement, with ideal clocks and no wires. The
layout runs below add the wires, the clock tree and the hold repair.

``make synth UNIT=<unit> PARAMS="-G N_SYM=<n>"`` synthesizes one unit at the
given size. Each run leaves its netlist, cell statistics, timing report, peak
memory and run time in ``build/syn``, and ``syn/table.py`` prints the table.

Results
-------

Every unit was synthesized by ``make synth`` at full size, except the two
below, whose full-size runs were not completed. The full-size ``nt_mlse`` run
was stopped at 8.4 GB in generic synthesis, when a layout on the same 24 GB
machine took 9.3 GB, and the full-size ``nt_ffe`` run was not started for the
same reason. Both were run at ``N_SYM`` = 32 instead. In ``nt_mlse`` that is
two of the ten blocks, with the tail step and the carry between blocks, and in
``nt_ffe`` every symbol has the same logic. At full size their cells are about
five times those listed, and only the fanout trees of the coefficients and the
valid bits grow, by one buffer level. The results are listed below (``make
synth``, or ``make synth UNIT=<unit>`` for one unit).

.. table:: Synthesis results at the slow corner before placement

   ==========  =============  =========  =========  =============  =======
   Unit        Word           Cells      Area um2   Worst slack    Memory
   ==========  =============  =========  =========  =============  =======
   nt_regs     full           10,224     1,365      +1,980.6 ps    0.2 GB
   nt_seq      full           1,236      172        +1,824.1 ps    0.2 GB
   nt_adapt    full           62,633     9,060      +1,295.4 ps    0.4 GB
   nt_tx       full           50,591     5,760      +727.7 ps      0.4 GB
   nt_rxfe     full           183,805    24,416     +369.5 ps      1.3 GB
   nt_dec      full           3,781      502        +2,104.4 ps    0.2 GB
   nt_cdr      full           4,972      653        +1,347.9 ps    0.2 GB
   nt_mon      full           67,149     9,487      +1,140.9 ps    0.6 GB
   nt_lbdfe    full           102,455    15,236     +994.5 ps      1.3 GB
   nt_mlse     32 symbols     191,777    26,594     +1,289.0 ps    2.2 GB
   nt_ffe      32 symbols     220,547    29,569     +1,720.3 ps    1.1 GB
   nt_top      own logic      19         1          no path        0.2 GB
   nt_top      32 symbols     570,817    78,218     +349.1 ps      4.7 GB
   ==========  =============  =========  =========  =============  =======

The top level's own logic is 19 cells between unit pins, two edge-detect
flops and their gates, so with the units as black boxes it has no timed path.
The paths through it and every other path between units are timed in the
flattened 32-symbol top level (``make netlist``). Its worst path, +349.1 ps,
runs inside ``nt_rxfe``, from a live slice gain register through an XOR and
carry chain whose result fans out through a buffer tree to the gain
register of another slice. The same path limits ``nt_rxfe`` itself (+369.5 ps
at full size, +346.0 ps at 32 symbols), the unit with the least margin.

Pipelining for timing
---------------------

A unit with less than about 300 ps of slack before placement is pipelined in
the RTL, because placement, wires and the clock tree take more than that.

In ``nt_mlse``, the window end state of a block was chosen in the tail-step
stage and the block-end and block-start states in the expansion stage, which
left one block with +243.5 ps in the tail stage and +273.7 ps in the
expansion. The three state choices now have a stage of their own, which
raised the worst slack of one block to +999.9 ps. The detector takes 10 cycles
and MLSE mode 21 cycles at the worst symbol, within its limit of 22. Both
figures of one block were taken with the same script, before buffering was
added to the mapping.

Layout
======

Method
------

``make pnr`` runs the stock OpenROAD flow on every unit, one at a time, from
one configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/constraint.sdc``). The flow synthesizes the unit again with its own
script, places it at 45 % utilization (lower for the two port-limited units
below), builds the clock tree, repairs setup and hold at the slow (WC) and
fast (BC) corners and routes it. At the end of
the flow ``syn/pnr/corners.tcl`` counts the routed signal nets and reports the
worst setup and hold slack at each corner with the extracted parasitics, and
``make pnr-report`` prints the figures with ``syn/pnr/report.py``, which fails
on a missing report or section and on any miss of the targets below.

- every signal net routed and no violation left by the detailed router;
- no negative setup or hold slack at either corner at 3011.8 ps.

The routed nets are the signal nets with two or more terminals, every one of
which must have a wire.

Constraints
-----------

The layout constraints differ from the synthesis constraints as listed below.

.. table:: Layout constraints

   =========================  ==========  ==================================================
   Constraint                 Value       Reason
   =========================  ==========  ==================================================
   setup uncertainty          50 ps       jitter and clock tree variation
   hold uncertainty           10 ps       jitter cancels on one edge, the propagated tree
                                          gives the skew
   input and output maximum   600 ps      a fifth of the cycle for the neighbouring unit
   input and output minimum   350 ps      the neighbour's flops sit on the same clock tree
   ``i_rst_n``                timed       the flow buffers the reset
   =========================  ==========  ==================================================

The flow places the pins two tracks apart on M4 and M5. ``nt_regs`` and
``nt_cdr`` have more ports than the die edge of their cells holds at 45 %, and
the pin placement stops with an error there. Both are placed at a lower
utilization, which sizes the die for the ports and leaves 4 to 7 % of the pin
slots spare. Their cells are not changed. The two units are listed below.

.. table:: Utilization of port-limited units

   ==========  =====  ================  ===========  =====  ========
   Unit        Pins   Slots at 45 %     Utilization  Slots  Die side
   ==========  =====  ================  ===========  =====  ========
   nt_regs     5,401  2,768             10 %         5,756  139.6 um
   nt_cdr      2,356  1,920             27 %         2,452  60.3 um
   ==========  =====  ================  ===========  =====  ========

Sizes
-----

A unit with more than about 40,000 cells at full size is laid out at a reduced
word (``N_SYM``), which keeps its structure and shortens the run. The sizes are
given below with the full-size cell counts of the synthesis results.

.. table:: Layout sizes (``PNR_UNITS`` in the Makefile)

   ==========  ==================  ===========
   Unit        Cells at full size  Layout word
   ==========  ==================  ===========
   nt_regs     10,224              full
   nt_seq      1,236               full
   nt_adapt    62,633              32
   nt_rxfe     183,805             32
   nt_dec      3,781               full
   nt_cdr      4,972               full
   nt_mon      67,149              32
   nt_tx       50,591              32
   nt_lbdfe    102,455             32
   nt_mlse     about 960,000       16
   nt_ffe      about 1,100,000     16
   ==========  ==================  ===========

Results
-------

The results are listed below (``make pnr-report UNIT=<unit>``, with
``PNR_SIZE=32`` for the 32-symbol units). Slack is given in picoseconds at
3011.8 ps, and each unit was laid out from the commit named.

.. table:: Layout results

   ==========  ====  =======  ===========  ===  ========  =======  ========  =======  ======  ========
   Unit        Word  Commit   Routed nets  DRC  WC setup  WC hold  BC setup  BC hold  Cells   Area um2
   ==========  ====  =======  ===========  ===  ========  =======  ========  =======  ======  ========
   nt_seq      full  286d2a3  1,858        0    +1,645.8  +85.8    +1,708.9  +36.0    1,913   238
   nt_dec      full  2ecf214  6,377        0    +1,626.0  +77.1    +2,000.2  +32.4    6,098   704
   nt_cdr      full  f2b5460  7,350        0    +1,292.8  +84.2    +1,889.8  +35.5    7,604   895
   nt_mon      32    2ecf214  32,869       0    +745.6    +69.0    +1,295.6  +23.8    33,617  4,400
   nt_tx       32    21034e3  13,252       0    +1,650.5  +74.0    +1,711.4  +30.5    13,873  1,686
   nt_lbdfe    32    21034e3  27,026       0    +700.6    +32.0    +1,622.4  +10.7    27,869  4,261
   ==========  ====  =======  ===========  ===  ========  =======  ========  =======  ======  ========

Every unit in the table meets the targets. The RTL of ``nt_dec``, ``nt_mon``,
``nt_tx`` and ``nt_lbdfe`` is the same in 286d2a3 as in the commits they were
laid out from. ``nt_cdr`` was laid out before its lock detector gained the eye
qualifier (``nt_cdr_eye``), so its figures are of the earlier RTL. ``nt_tx``
and ``nt_lbdfe`` were laid out before the corner report joined the flow, so
``syn/pnr/corners.tcl`` was run on their finished layouts through the flow's
``run`` target. The worst setup path of ``nt_mon`` runs from the ``i_pattern``
input to the ``o_lol`` output with no flop in the unit, so both port delays
apply to it.

``nt_regs`` has not been routed (RTL of 2ecf214). At 45 % its pin placement
stopped with the error above, and at 10 % its detailed router was stopped in
the first iteration at 11.4 GB, when the machine ran out of memory, because
the die that the ports need is about four times the area of a 45 % die. After
global routing it had +873.4 ps setup and +43.3 ps hold slack in the flow's
own report, with 24,326 cells (2,269 um2). ``nt_adapt`` at 32 symbols was
still being routed when these figures were taken, from the RTL of 2ecf214,
before its tracking gear. After global routing it had +926.5 ps setup and
+20.0 ps hold slack in the flow's own report, with 37,100 cells (5,017 um2).

The run time and the peak memory of each layout are listed below, for
planning further runs.

.. table:: Layout runs

   ==========  =======  ==========  ===========
   Unit        Threads  Run time    Peak memory
   ==========  =======  ==========  ===========
   nt_seq      2        6 min       1.3 GB
   nt_dec      2        24 min      2.2 GB
   nt_cdr      2        40 min      3.4 GB
   nt_mon      4, 2     105 min     9.1 GB
   nt_tx       4        28 min      4.9 GB
   nt_lbdfe    4        98 min      9.3 GB
   ==========  =======  ==========  ===========

Units not laid out
------------------

``nt_rxfe``, ``nt_mlse`` and ``nt_ffe`` have not been laid out. At their
smallest layout words they keep more cells than the machine can route: 32
symbols for the 32 slices of ``nt_rxfe`` (73,784 cells in ``make synth``), one
16-symbol block of ``nt_mlse`` (89,700 cells) and one 16-phase group of
``nt_ffe`` (111,276 cells in the flow's own synthesis). ``nt_mon`` and
``nt_lbdfe`` took 0.27 and 0.33 GB per thousand cells in detailed routing, so
these three would need about 20 to 37 GB, against the 24 GB of a machine that
also runs synthesis and simulation.

Netlist checks
==============

The top level is synthesized flattened at ``N_SYM`` = 32, the smallest word
that the 32 ADC slices allow, by ``make netlist``, with the synthesis script
above. The netlist is simulated in Icarus with the ASAP7 RVT cell models and
``empty.v`` of the flow, under cocotb, by ``syn/netlist.py``. The model runs at
the same word when ``NT_N_SYM`` is set, which the runner does. Neither target
is part of the per-landing CI, because each takes more than two minutes.

``make netlist-test`` runs ``test_random_ffe::test_random_ffe_small_signals``,
with the testbench comparing every output against the model in every cycle.
``make netlist-x`` runs ``test_netlist_x::test_reset_from_x``. It drives only
the inputs, so every register starts at X, holds ``i_rst_n`` low for three
rising edges and checks that the control outputs (``o_tx_ready``,
``o_rx_valid``, ``o_link_up``, ``o_irq``, ``o_pready``, ``o_pslverr``,
``o_pi_code``, ``o_vga_code`` and ``o_ctle_code``) are known after every edge
and low where the specification requires it. It then sends 60 random ADC and
host words and checks the control outputs in every cycle and the host words
whenever ``o_rx_valid`` is high, counts the cycles with an unknown DAC word and
reads ``CTRL`` over APB. The results are listed below.

.. table:: Netlist results (Icarus, 32-symbol top level, 570,817 cells)

   ===================================================  ======  =================================
   Test                                                 Result  Run
   ===================================================  ======  =================================
   ``test_netlist_x::test_reset_from_x``                pass    268 ns simulated in 169 s
   ``test_random_ffe::test_random_ffe_small_signals``   pass    1,274 ns simulated in 954 s
   ===================================================  ======  =================================

From X, every control output was known after the first reset edge and stayed
known, the host words were known whenever ``o_rx_valid`` was high, no DAC word
was unknown in the 60 cycles of traffic, and ``CTRL`` read its reset value.
The gate-level simulation runs at about 0.3 cycles per second. The netlist
was synthesized before the long-reach reset set and the latest ``nt_seq`` and
``nt_adapt`` changes reached the design, and the model and tests of the same
revision were used.
