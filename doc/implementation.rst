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

RESULTS_TABLE

Pipelining for timing
---------------------

A unit with less than about 300 ps of slack before placement is pipelined in
the RTL, because placement, wires and the clock tree take more than that.

In ``nt_mlse``, the window end state of a block was chosen in the tail-step
stage and the block-end and block-start states in the expansion stage, which
left one block with +243.5 ps in the tail stage and +273.7 ps in the
expansion. The three state choices now have a stage of their own, so the
detector takes 10 cycles and MLSE mode 21 cycles at the worst symbol, within
its limit of 22. The figures of one block before and after the change were
taken with the same script before buffering was added to the mapping.

Layout
======

``make pnr`` runs the stock OpenROAD flow on every unit, one at a time, from
one configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/constraint.sdc``). The flow synthesizes the unit again with its own
script, places it at 45 % utilization, builds the clock tree, repairs setup
and hold at the slow (WC) and fast (BC) corners and routes it. At the end of
the flow ``syn/pnr/corners.tcl`` counts the routed signal nets and reports the
worst setup and hold slack at each corner with the extracted parasitics, and
``make pnr-report`` prints the figures with ``syn/pnr/report.py``, which fails
on a missing report or section and on any miss of the targets below.

- every signal net routed and no violation left by the detailed router;
- no negative setup or hold slack at either corner at 3011.8 ps.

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

A unit with more than about 40,000 cells at full size is laid out at a reduced
word (``N_SYM``), which keeps its structure and shortens the run. The sizes are
given below with the full-size cell counts of section Results.

PNR_SIZES

The results are listed below.

PNR_RESULTS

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

NETLIST_RESULTS
