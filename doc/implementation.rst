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
