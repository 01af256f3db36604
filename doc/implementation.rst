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
full-size top level is timed by linking the unit netlists with the netlist of
its own logic. Section Synthesis says which units of the 320-symbol block
have been synthesized whole. A top level at a reduced word of 64 symbols is
synthesized for the netlist checks. Each unit is laid out on its own with the
stock OpenROAD flow, at full size where it has fewer than about 40,000 cells
and at a reduced word otherwise.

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
   =========================  ==========  ================================================

Every input other than the clock has these delays, ``i_rst_n`` included,
because ABC buffers the reset net like any other port net.

The timing is taken before placement, with ideal clocks and no wires. The
layout runs below add the wires, the clock tree and the hold repair.

``make synth UNIT=<unit> PARAMS="-G N_SYM=<n>"`` synthesizes one unit at the
given size. Each run leaves its netlist, cell statistics, timing report, peak
memory and run time in ``build/syn``, and ``syn/table.py`` prints the table.

A unit that needs more memory in one run than a shared machine leaves is split
at its module boundaries (``make synth UNIT=<unit> SPLIT=split``). Every run of
a split unit elaborates the whole unit with its hierarchy, keeps one module,
leaves the submodules of that module as boxes and maps it with the script
above. OpenSTA then links the module netlists and times the unit as one
design, so the paths across module boundaries are timed as in a flat run.
Logic is not optimized across a boundary, which costs cells but hides no path.

``make synth-link`` times the full-size top level. It links the netlist of the
top level's own logic with the full-size netlists of all units and times them
as one design. The constraints then apply at the ports of the top level only,
and every path between units is timed from flop to flop with its actual
drivers and loads. Note that each unit was mapped on its own, with its port
nets sized for a BUFx2 driver and a 2 fF load.

The lane reset (``i_rst_n`` and not ``restart``) is driven by the flop
``restart_r`` of ``nt_regs_rate`` for one cycle at each rate change, and in
the top level it reaches the reset input of every unit but ``nt_regs``.
``make synth-reset`` times it at full size as one design. It links the
full-size netlists of ``nt_regs``, of the top level's own logic (``make synth
UNIT=nt_top BOXES=...``) and of ``nt_seq``, ``nt_adapt``, ``nt_tx``,
``nt_dec``, ``nt_cdr`` and ``nt_mon``, and reports for each unit the worst
path from ``restart_r`` through the unit's reset input to a flop of the unit.
``nt_rxfe``, ``nt_ffe``, ``nt_lbdfe`` and ``nt_mlse`` are too large to
synthesize whole at 320 symbols on a shared machine, so each is linked as the
fan-out cone of its reset input (``make synth UNIT=<unit> CONE=i_rst_n``). That
run elaborates the whole unit at full size, keeps the logic from ``i_rst_n``
to the flops it reaches and those flops, makes the other inputs of that logic
ports without a driver and maps the rest with the script above. The memory
pass, which maps memories to flops and moves a flop that drives a read address
behind the read, runs on the whole unit before the cut only when ``i_rst_n``
reaches a memory or ROM port or one of its flops drives one, as in
``nt_rxfe``, ``nt_lbdfe``, ``nt_tx`` and ``nt_mon``. Otherwise the memories lie
outside the cone and are removed unmapped with the rest, which keeps the port
merging of that pass off the delay arrays of ``nt_ffe``. The cut design is
then the same as with every memory mapped first. That was checked on
``nt_ffe`` at 64 symbols and on ``nt_mlse``, ``nt_seq``, ``nt_dec`` and
``nt_cdr`` at 320, which have the same cells and flops in the cut design and
the same slack from ``i_rst_n`` both ways. Note that ABC can map the same cut
design differently when only the order of its objects changes, which moved
the slack from ``i_rst_n`` of ``nt_mon`` by 30.8 ps. The cone has the full
fan-out of the reset, so ABC buffers it as in the whole unit, but it is
mapped without the logic beside it. On the units synthesized both ways (``nt_seq``, ``nt_dec``, ``nt_cdr``,
``nt_tx`` and ``nt_mon``) the cone gave between 22.3 ps less and 119.7 ps more
slack from ``i_rst_n`` than the whole unit, so a cone figure is read with that
error.

Results
-------

The units synthesized whole at 320 symbols are listed below (``make synth
UNIT=<unit>``), every one from the RTL of 59140bb, whose RTL is that of main.
The last column is the worst slack from ``i_rst_n`` with its input delay of
300 ps. In every unit the worst path is elsewhere.

.. table:: Synthesis at 320 symbols

   ==============  ========  =======  =========  ===========  ================
   Unit            Run       Cells    Area um2   Worst slack  From ``i_rst_n``
   ==============  ========  =======  =========  ===========  ================
   nt_seq          full      1,632    224        +1,695.3 ps  +2,404.2 ps
   nt_regs         full      11,230   1,504      +1,902.8 ps  +1,930.4 ps
   nt_dec          full      7,013    928        +2,057.3 ps  +2,547.3 ps
   nt_cdr          full      8,764    1,135      +1,334.9 ps  +2,455.8 ps
   nt_tx           full      101,221  11,558     +330.2 ps    +2,060.4 ps
   nt_mon          full      123,130  17,086     +707.6 ps    +2,184.7 ps
   nt_adapt        full      127,087  17,063     +330.8 ps    +2,244.3 ps
   nt_top          own       2,434    212        +2,261.5 ps  +2,261.5 ps
   ==============  ========  =======  =========  ===========  ================

The own logic of the two-rate top level holds the gates that clear the DAC
word while ``restart`` is high, so it has a timed path from ``i_rst_n`` to the
outputs that it holds low in reset. The worst path of ``nt_tx`` is the
precoder's prefix sum, nine levels deep. In ``nt_cdr``, ``nt_mon`` and
``nt_adapt`` it starts at the rate input, whose fanout ABC buffers as a chain
(24 buffers, about 1.9 ns, in ``nt_mon``), which placement rebuilds as a
tree.

``nt_lbdfe`` at 320 symbols was synthesized split into its modules
(``make synth UNIT=nt_lbdfe SPLIT=split``) from 6352943, whose ``nt_lbdfe``
RTL is that of main, because the single run stops at the machine's memory at
8.9 GB: 856,431 cells, 105,057 um2 and +803.2 ps at the slow corner, with a
peak of 8.0 GB in its largest module and 34 minutes. Its worst path runs from
a sub-chain register of segment 28 through the upper tree, the root and the
rate mux into the seed register, and the group-0 pre-cell chain follows at
+850.2 ps. The select cell alone has 137,857 cells and +516.4 ps.

``nt_rxfe``, ``nt_ffe``, ``nt_mlse`` and the linked top level have not been
synthesized whole at 320 symbols. The ABC mapping of ``nt_rxfe`` was stopped
after 46 minutes, against 82 minutes for the whole run at 160 symbols. Their
160-symbol results are in Section One-rate block at 160 symbols.

Lane reset
----------

The lane reset was timed at full size by ``make synth-reset``, which links
the reset cones of all four large units, with every netlist made from the RTL
of 59140bb. Every path starts at ``restart_r`` (91.2 ps clock-to-Q at the
slow corner), runs through an inverter, a buffer and the AND gate of the top
level's own logic to the reset inputs of the units (291.4 ps), and then
through the buffer tree of each unit to its flops. The worst slack per unit
is listed below. ``nt_cdr`` takes the lane reset at ``i_lane_rst_n``.

.. table:: Lane reset from ``restart_r`` to the flops of each unit (``make synth-reset``)

   ==========  ==================================  ===========
   Unit        Netlist                             Worst slack
   ==========  ==================================  ===========
   nt_seq      whole, 320                          +2,401.4 ps
   nt_adapt    whole, 320                          +2,233.7 ps
   nt_tx       whole, 320                          +2,210.4 ps
   nt_rxfe     reset cone, 320                     +2,285.1 ps
   nt_ffe      reset cone, 320                     +2,427.6 ps
   nt_lbdfe    reset cone, 320                     +2,571.9 ps
   nt_mlse     reset cone, 320                     +2,502.4 ps
   nt_dec      whole, 320                          +2,540.7 ps
   nt_cdr      whole, 320                          +2,256.8 ps
   nt_mon      whole, 320                          +2,174.4 ps
   ==========  ==================================  ===========

The worst path of the lane reset ends at the block output ``o_tx_ready``,
with +2,004.9 ps. The cone of ``nt_ffe`` holds the valid pipeline and the
tap tail, whose widths do not depend on ``N_SYM``, so at 64 and at 320
symbols it has the same 328 flops and, timed alone, +2,437.8 ps from
``i_rst_n``. At 320 symbols its run took 4.8 minutes and 5.3 GB (``make synth
UNIT=nt_ffe CONE=i_rst_n``), and the linked timing took 1.3 GB.

One-rate block at 160 symbols
-----------------------------

Every unit of the one-rate block, 160 symbols wide, was synthesized and
timed at full size by ``make synth UNIT=<unit>``. ``nt_mlse`` was split into its ten modules, because its branch
metric module alone takes 5.1 GB. ``nt_ffe`` is one module and was mapped in
one run. The results are
listed below, each with the commit whose RTL it was made from.

.. table:: Synthesis of the one-rate block at the slow corner before placement

   ==========  ==================  =======  ===========  =========  =============  =======
   Unit        Run                 RTL      Cells        Area um2   Worst slack    Memory
   ==========  ==================  =======  ===========  =========  =============  =======
   nt_regs     full                1c7c885  10,540       1,418      +1,964.3 ps    0.2 GB
   nt_seq      full                159ab63  1,484        205        +1,676.9 ps    0.2 GB
   nt_adapt    full                a49eb58  72,500       10,113     +765.4 ps      0.5 GB
   nt_tx       full                a0b8c50  50,591       5,760      +727.7 ps      0.4 GB
   nt_rxfe     full                36f837c  182,939      24,362     +674.6 ps      1.3 GB
   nt_dec      full                a0b8c50  3,781        502        +2,104.4 ps    0.2 GB
   nt_cdr      full                a0b8c50  6,541        850        +1,386.0 ps    0.2 GB
   nt_mon      full                a0b8c50  67,149       9,487      +1,140.9 ps    0.6 GB
   nt_lbdfe    full                12b1af2  416,260      50,530     +966.4 ps      4.4 GB
   nt_mlse     full, 10 modules    414e728  1,026,735    141,119    +1,350.1 ps    5.1 GB
   nt_ffe      full                2ecf214  1,084,470    143,041    +1,625.2 ps    4.8 GB
   nt_top      own logic           a0b8c50  22           1          no path        0.2 GB
   nt_top      full, linked        mixed    2,601,474    351,209    +374.3 ps      7.5 GB
   nt_top      32 symbols, flat    159ab63  573,780      78,492     +974.5 ps      5.1 GB
   ==========  ==================  =======  ===========  =========  =============  =======

The memory is the peak of the largest Yosys run, and for the linked top level
that of OpenSTA. The 32-symbol top level took 42 minutes in Yosys,
``nt_rxfe`` 82 minutes, ``nt_mlse`` 45 minutes and the linked timing
4 minutes.

The ``nt_ffe`` netlist of 2ecf214 took 88 minutes. Its RTL differs from
that of a0b8c50 only in form (the phase group as the parameter
``PHASE_GROUP`` with the former constant 16 as its default, and the 3:2
compressor levels of stages 2 and 3 as calls of one function). The linked top
level joined the ``nt_mlse`` and ``nt_ffe`` netlists of 2ecf214, the
``nt_rxfe`` netlist of 3259d5d, which is identical byte for byte to that of
a0b8c50, and the netlists of a0b8c50 for the other units.

The worst path of ``nt_mlse`` runs from the coefficient input through the
arithmetic of the expected levels to a flop. The worst path of ``nt_ffe``
starts at a register whose fanout ABC buffers as a chain of twelve buffers,
which placement replaces with a tree. The worst path of ``nt_adapt`` runs from
the window input ``i_adapt_win`` to a flop of the engine, whose first group
is visited in the cycle in which the closed sums arrive.

The top level's own logic is 22 cells between unit pins, the edge-detect flops
and the gates that hold status outputs low in reset, so with the units as
black boxes it has no timed path. The linked top level holds every unit, so
every path between units is timed from flop to flop. Its worst path is the
slice gain path inside ``nt_rxfe``, with +374.3 ps against the +369.5 ps of
the unit with its port constraints. The worst path between units has
+963.4 ps and runs from a register of ``nt_regs`` into ``nt_adapt``, to the
same flop as the worst path of ``nt_adapt`` itself. The worst path of the
32-symbol top level of a0b8c50, +305.4 ps, had the same cells as the
``nt_rxfe`` slice gain path: an XOR and carry chain from a slice gain
register whose result fans out through a buffer tree to the gain register of
another slice. With the gain path split over two cycles, the worst path of
the 32-symbol top level of 159ab63 has +974.5 ps and starts at a register
whose fanout ABC buffers as a chain of sixteen-way buffers.

The loss of lock of the PRBS checker is flagged in the cycle of the word that
causes it, so the host word reaches the ``INT_STATUS`` register through
``nt_mon`` in one cycle. That path was timed at full size in a top level that
holds only ``nt_dec``, ``nt_mon``, ``nt_regs`` and ``nt_seq``, split at its
module boundaries so that the unit pins keep their names. It has 84,016 cells
and a worst slack of +1,379.0 ps and was run as below.

.. code-block:: sh

   make synth UNIT=nt_top SPLIT=split THROUGH=u_mon/o_lol SYN_OUT=build/syn/nt_top_status \
     BOXES="nt_adapt nt_tx nt_rxfe nt_ffe nt_lbdfe nt_mlse nt_cdr"

The worst paths through ``u_mon/o_lol`` from each unit are listed below. They
all end at the ``CHK_LOL`` status flop.

.. table:: Checker loss of lock to ``INT_STATUS`` at full size (a0b8c50)

   ============================================================  =============
   Path                                                          Slack
   ============================================================  =============
   from a flop of ``nt_dec``                                     +2,072.8 ps
   from a register of ``nt_regs``                                +1,781.0 ps
   from a flop of the checker in ``nt_mon``                      +1,725.1 ps
   ============================================================  =============

The slowest path runs from the checker through the expected word, the
comparison with the host word, the reduction of the 320 mismatch bits and the
error count limit. In the linked top level, with ``nt_mon`` mapped in one run,
the worst path through the loss of lock has +1,603.9 ps.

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

The slice gain re-centering of ``nt_rxfe`` had +369.5 ps at full size and
+305.4 ps in the 32-symbol top level, 5.4 ps above the limit. It is now split
over two cycles, which leaves the unit at +674.6 ps. No other unit is below
the limit.

One path of the linked lane reset design is below it. The block reset
reaches the rate input of ``nt_adapt`` through the rate gate of the top
level's own logic (the rate in force, forced to R106 while ``i_rst_n`` is
low) with +227.7 ps, most of it a chain of 18 buffers that ABC builds on the
rate fanout and that placement rebuilds as a tree (``make synth-reset``).

Layout
======

Method
------

``make pnr`` runs the stock OpenROAD flow on every unit, one at a time, from
one configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/constraint.sdc``). The flow synthesizes the unit again with its own
script, places it at 45 % utilization (lower for the units named in Sections
Constraints and Forms), builds the clock tree, repairs setup and hold at the
slow (WC) and fast (BC) corners and routes it. Hold is repaired to a margin of
20 ps (``HOLD_SLACK_MARGIN``), because the routed wires of a path to an
output can take about 10 ps of hold slack after the last repair, which runs
on the global routes. At the end of the flow ``syn/pnr/corners.tcl`` counts
the routed signal nets and reports the worst setup and hold slack at each
corner with the extracted parasitics, the port hold slack against each
corner's own figures and the insertion delay of the clock tree (Section
Constraints). ``make pnr-report`` prints the figures with
``syn/pnr/report.py``, which fails on a missing report or section and on any
miss of the targets below.

- every signal net routed and no violation left by the detailed router;
- no negative setup or hold slack at either corner at 3011.8 ps.

The routed nets are the signal nets with two or more terminals, every one of
which must have a wire.

Constraints
-----------

The layout constraints (``syn/pnr/constraint.sdc``) keep the clock, the
driving cell and the load of the synthesis constraints and differ from them as
listed below. Every input other than the clock is constrained alike,
``i_rst_n`` included.

.. table:: Layout constraints

   =========================  ==========  ==================================================
   Constraint                 Value       Reason
   =========================  ==========  ==================================================
   setup uncertainty          50 ps       jitter and clock tree variation
   hold uncertainty           10 ps       jitter cancels on one edge, the propagated tree
                                          gives the skew
   input and output maximum   600 ps      a fifth of the cycle for the neighbouring unit
   input minimum              106.8 ps    the launching flop of the neighbour, fast corner
   output minimum             -146.0 ps   the capturing flop of the neighbour, slow corner
   =========================  ==========  ==================================================

The minimum delays model the flop of the neighbouring unit on a clock tree of
its own, whose root is at the same time as the clock port of the unit. An
input is launched at the smallest insertion delay of that tree plus the
shortest clock-to-Q of the flop, and an output must arrive after the largest
insertion delay plus the hold time, so the output minimum is negative. The
figures at each corner are given below. The flop is DFFHQx4, the only flop
that the flow maps to, and its clock-to-Q and hold time are read from the
ASAP7 RVT Liberty of the corner (SEQ, SS for WC and FF for BC) at a clock
transition of 20 ps, the clock-to-Q at the smallest load of the table (1.44 fF)
and the hold time at the fastest data transition (5 ps), each the worse of
rise and fall.

.. table:: Neighbour flop figures per corner

   ===================================  ==========  ==========  ===============================
   Figure                               WC          BC          Source
   ===================================  ==========  ==========  ===============================
   smallest insertion delay             110.1 ps    56.5 ps     ``nt_seq`` tree of 41cf571
   largest insertion delay              122.2 ps    63.3 ps     ``nt_seq`` tree of 41cf571
   clock-to-Q, shortest                 98.1 ps     50.3 ps     DFFHQx4 Liberty
   hold time                            23.8 ps     11.5 ps     DFFHQx4 Liberty
   input minimum                        208.2 ps    106.8 ps    smallest insertion + clock-to-Q
   output minimum                       -146.0 ps   -74.8 ps    -(largest insertion + hold)
   ===================================  ==========  ==========  ===============================

The insertion delays are those of a routed ``nt_seq`` (219 flops, three
buffer levels), the smallest tree of any unit, whose root is the clock port
of the unit. Its earliest flop clock bounds the launch of an input from
below, so the input figure is the pessimistic one for every neighbour. For an
output the deeper tree of a larger neighbour is the pessimistic side, and the
trees of the larger forms are deeper (Section Results). The output figure
therefore assumes a neighbour whose flops are clocked no later than those of
``nt_seq``, which holds where the clock ports of the units are balanced for
equal insertion at the flops. The figure of the 32-symbol ``nt_mon`` tree
after clock tree synthesis (304.3 ps at WC, -328.1 ps as an output minimum)
is past what the hold repair of ``nt_seq`` meets: the repair stops at its
buffer limit with -137.5 ps left on the outputs.

The flow reads one constraint file for both corners (``CORNERS`` in
``syn/pnr/config.mk``), and OpenSTA gives a port delay no corner. Separate
constraints per corner would need a mode per corner, which the stock flow does
not define. Both corners therefore check the ports against the bound that is
the harder one for each check, the input minimum of the fast corner and the
output minimum of the slow corner. ``syn/pnr/corners.tcl`` reports in addition
the worst hold slack of the paths from the inputs and to the outputs against
the figures of each corner's own column, and ``make pnr-report`` prints them
for information. The targets are the slacks against the bound.

The flow places the pins two tracks apart on M4 and M5. ``nt_regs`` and
``nt_cdr`` have more ports than the die edge of their cells holds at 45 %,
and the pin placement stops with an error there. A die sized for the ports of
``nt_regs`` on M4 and M5 alone (10 %, a side of 139.6 um) is too large to
route in the memory of the machine, so the pins of both units are placed on
M4 and M6 at the left and right edges and on M5 and M7 at the top and bottom,
at a lower utilization. The two upper layers add 0.75 times the slots per
micron of edge, which lets the die shrink to a third of the area with the same
share of spare slots. Their cells are not changed. The two units are listed
below.

.. table:: Pin placement of port-limited units

   ==========  =====  ==========  ===========  =====
   Unit        Pins   Layers      Utilization  Slots
   ==========  =====  ==========  ===========  =====
   nt_regs     5,477  M4 to M7    32 %         5,976
   nt_cdr      4,624  M4 to M7    27 %         5,424
   ==========  =====  ==========  ===========  =====

Forms
-----

A unit with more than about 40,000 cells at full size is laid out in a
reduced form, which keeps every stage of the unit and shortens the run. The
form is set by ``N_SYM`` and, where the structure needs it, by a further
parameter (``PNR_UNITS`` in the Makefile lists both). Every form carries both
rates, so its word must leave both rates legal: a multiple of twice the DFE
segment, the MLSE block and the slice count of the form. The forms are given
below with the cell counts of the synthesis at full size (Section Synthesis).

.. table:: Layout forms

   ========  ==================  ================================================
   Unit      Cells at full size  Layout form
   ========  ==================  ================================================
   nt_regs   11,230              full
   nt_seq    1,632               full
   nt_adapt  127,087             32 symbols
   nt_rxfe   not synthesized     20 symbols in 2 slices (``N_SLICE`` 2)
   nt_dec    7,013               full
   nt_cdr    8,764               full
   nt_mon    123,130             32 symbols
   nt_tx     101,221             32 symbols
   nt_lbdfe  856,431             12 symbols in two segments of 6 (``SEG`` 6)
   nt_mlse   not synthesized     4 symbols in blocks of 2 (``BLK`` 2)
   nt_ffe    not synthesized     4 symbols in one phase group (``PHASE_GROUP`` 4)
   ========  ==================  ================================================

``nt_rxfe``, ``nt_mlse`` and ``nt_ffe`` have not been synthesized whole at
320 symbols. At 160 symbols they had 182,939, 1,026,735 and 1,084,470 cells.

``nt_rxfe`` keeps five samples per slice in R106 and ten in R212. Its 32
slices cannot be kept, because each slice costs about 1,370 cells, so 32
slices at one symbol each are 73,784 cells. The slice gain re-centering runs
from the gain register of every slice through the sum of the gain deviations
to the gain of every slice, so its length follows the number of slices and
not the symbols per slice, and the 2-slice form does not time it at its full
length. The mean deviation of the gains is registered one cycle before it is
taken from every gain (Receive Front End document, section Gain
re-centering), so the sum over the slices and the move of every slice fall in
separate cycles. The two paths were timed before placement on the one-rate
unit of 36f837c (``make synth UNIT=nt_rxfe``, with a short OpenSTA script of
the same constraints), as below.

.. table:: Slice gain path of ``nt_rxfe`` before placement (36f837c)

   =======  ======  =================  =========  ===========
   Symbols  Slices  Path               Cells      Worst slack
   =======  ======  =================  =========  ===========
   160      32      sum to mean        182,939    +1,243.7 ps
   160      32      mean to the gains  182,939    +1,642.3 ps
   32       32      sum to mean        73,331     +1,176.2 ps
   32       32      mean to the gains  73,331     +1,625.0 ps
   =======  ======  =================  =========  ===========

``nt_mlse`` is laid out in blocks of 2 rather than in one block of 4, so that
R106 keeps one block per word, and the tail rate mux is part of the form.
``nt_lbdfe`` keeps one segment per half word. The 4-symbol phase group of
``nt_ffe`` is a dense multiplier array and the 12-symbol ``nt_lbdfe`` carries
16 sub-chains and a 16:1 seed mux per segment, both dense in M2 and M3, so
their dies are sized for routing: ``nt_ffe`` at 30 % utilization with a
placement density of 0.36 and ``nt_lbdfe`` at 35 % with 0.45
(``syn/pnr/config.mk``).

Results
-------

The layouts are listed below (``make pnr-report UNIT=<unit>``, with
``PNR_SIZE`` and ``PNR_PARAMS`` for a reduced form, for example
``PNR_SIZE=4 PNR_PARAMS="BLK 2"`` for ``nt_mlse``). Slack is given in
picoseconds at 3011.8 ps, the RTL column gives the commit the unit was laid
out from, and the last column is the largest insertion delay of the clock
tree at WC.

.. table:: Layout results

   ========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  =========
   Unit      Form              RTL      Routed nets  DRC  WC setup  WC hold  BC setup  BC hold  Cells   Insertion
   ========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  =========
   nt_regs   full              b5c6fba  27,917       0    +850.8    +44.8    +1,341.2  +2.7     24,230  172.0
   nt_seq    full              2a3151e  2,359        0    +1,574.7  +23.3    +1,674.8  +10.3    2,417   126.9
   nt_adapt  32                59140bb  50,492       0    +458.5    +50.0    +1,532.3  +20.4    51,475  244.3
   nt_rxfe   20, N_SLICE 2     59140bb  33,663       0    +1,100.9  +54.4    +1,902.8  +8.3     34,276  195.2
   nt_dec    full              ece4469  12,536       0    +1,312.4  +51.6    +1,528.3  +2.4     11,745  134.5
   nt_cdr    full              21a4b8f  13,229       0    +1,167.0  +49.7    +1,831.1  +4.7     12,965  131.9
   nt_mon    32                b5c6fba  36,990       0    +393.7    +68.1    +1,130.9  +16.3    37,754  220.8
   nt_tx     32                ece4469  13,469       0    +1,439.4  +43.1    +1,679.4  +1.7     14,058  143.6
   nt_lbdfe  12, SEG 6         59140bb  45,650       0    +412.0    +46.4    +1,488.8  +16.9    47,588  277.8
   nt_mlse   4, BLK 2          ece4469  27,195       0    +836.5    +50.8    +1,675.3  +4.5     28,365  189.6
   nt_ffe    4, PHASE_GROUP 4  59140bb  36,670       0    +1,619.1  +53.0    +2,035.0  +19.1    38,695  251.1
   ========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  =========

Every row meets the targets. The port hold slack against each corner's own
figures (Section Constraints) is listed below, in picoseconds. It is positive
in every row.

.. table:: Port hold slack against each corner's own figures

   ========  ========  =========  ========  =========
   Unit      WC input  WC output  BC input  BC output
   ========  ========  =========  ========  =========
   nt_regs   +146.2    +135.0     +54.4     +73.9
   nt_seq    +124.7    +183.1     +56.4     +81.5
   nt_adapt  +195.7    +193.5     +76.9     +91.6
   nt_rxfe   +170.5    +144.7     +63.6     +79.5
   nt_dec    +153.0    +153.8     +64.4     +73.6
   nt_cdr    +151.1    +144.9     +59.1     +75.9
   nt_mon    +200.0    +156.7     +72.9     +87.5
   nt_tx     +144.5    +148.7     +53.6     +72.9
   nt_lbdfe  +239.1    +187.9     +91.7     +107.6
   nt_mlse   +187.7    +140.9     +67.5     +75.7
   nt_ffe    +276.0    +195.1     +105.1    +111.7
   ========  ========  =========  ========  =========

The worst setup path of ``nt_mon`` runs from the ``i_pattern`` input to the
``o_lol`` output with no flop in the unit, so both port delays apply to it.
The worst setup paths of ``nt_regs`` end at the committed-bank outputs, and
that of ``nt_adapt`` at the step strobe of the update engine.

The RTL of every unit at the commit it was laid out from is that of main,
with two exceptions. The ``nt_tx`` RTL of ece4469 differs from main in how its
underrun counter is written, and ``make eqy UNIT=nt_tx REV=ece4469
PNR_SIZE=32`` on main proves the two equivalent at the form (Section
Equivalence of layout revisions). The ``nt_adapt`` files of 59140bb differ
from main in two comments only. The run time of ``nt_cdr`` includes a pause
of 9 minutes and that of ``nt_tx`` one of 24 minutes, in which their routes
were stopped to free memory for other runs. The ``nt_mon`` and ``nt_regs``
runs are the finished flows, whose detailed routing ran on three threads,
after an earlier route of each was stopped.

The run time and the peak memory of each layout are listed below, for
planning further runs. Where two thread counts are given, the second is that
of detailed routing. The runs shared the machine with other layouts,
syntheses and simulations.

.. table:: Layout runs

   ========  =======  ========  ===========
   Unit      Threads  Run time  Peak memory
   ========  =======  ========  ===========
   nt_regs   2, 3     43 min    7.2 GB
   nt_seq    2        4 min     1.4 GB
   nt_adapt  2, 3     66 min    13.2 GB
   nt_rxfe   2, 3     42 min    8.9 GB
   nt_dec    2        17 min    3.3 GB
   nt_cdr    2        30 min    4.2 GB
   nt_mon    2, 3     39 min    9.9 GB
   nt_tx     2        50 min    4.2 GB
   nt_lbdfe  2, 5     43 min    14.9 GB
   nt_mlse   2        37 min    7.8 GB
   nt_ffe    2, 5     48 min    14.5 GB
   ========  =======  ========  ===========

Equivalence of layout revisions
-------------------------------

A layout made from an older commit stands for the RTL of main when the RTL of
the unit at that commit is equivalent to it at the size and parameters of the
layout form. ``make eqy`` checks this with eqy, for example as below.

.. code-block:: sh

   make eqy UNIT=nt_tx REV=ece4469 PNR_SIZE=32

The target extracts ``rtl/`` of the commit with ``git archive`` into
``build/eqy`` and reads that revision and the working tree with the slang
front end of Yosys, without assertions (``syn/eqy.eqy``). Only the ports and
the flop outputs keep their names, so eqy matches the two designs at their
ports and state and proves each partition of logic between them. A partition
is tried by SAT induction to depth 5 with a limit of 600 s and then by
SymbiYosys (smtbmc with bitwuzla, depth 5, 1,800 s). A partition that neither
strategy proves fails the check, and so does a run that stops on an error.

The run against the layout commit of ``nt_tx`` is listed below. The run
time is the wall time of eqy, beside two layouts in detailed routing.

.. table:: Layout revisions against the RTL of main (``make eqy``)

   ==========  ==========  =============  ==========  ======  ========
   Unit        Form        Layout commit  Partitions  Result  Run time
   ==========  ==========  =============  ==========  ======  ========
   nt_tx       32          ece4469        354         pass    73 s
   ==========  ==========  =============  ==========  ======  ========

Larger forms
------------

The smallest forms that keep the full word of a slice, block or phase group
are larger than the forms laid out: 32 symbols for the 32 slices of
``nt_rxfe`` (73,784 cells in ``make synth``), one 16-symbol block of
``nt_mlse`` (89,700 cells) and one 16-phase group of ``nt_ffe`` (111,276 cells
in the flow's own synthesis). At the 0.3 GB per thousand cells that detailed
routing takes here, they would need about 22 to 33 GB, against the 24 GB of a
machine that also runs synthesis and simulation.

Netlist checks
==============

The top level is synthesized at ``N_SYM`` = 64, the smallest word in which the
32 ADC slices allow both rates, by ``make netlist``. It is split at its module
boundaries as described above, and the 54 module netlists are joined into one
file for the simulator. A flat run at this word does not fit in 8 GB, and one
stopped in the generic mapping at 7.3 GB after 9 minutes. For this target the
SAT sweep of ABC is bounded to 10,000 conflicts per node
(``FRAIG_CONFLICTS``), because unbounded it takes about 11 minutes on the
signal detector of ``nt_rxfe`` alone. A node left undecided is only not
merged, and the 16 modules seen in both a bounded and an unbounded run have
the same cell counts.

The netlist is simulated in Icarus with the ASAP7 RVT cell models and
``empty.v`` of the flow, under cocotb, by ``syn/netlist.py``. The model runs at
the same word when ``NT_N_SYM`` is set, which the runner does. Both targets
share one Icarus build in ``build/netlist``, so the second target is started
once the first has built it. Neither target is part of the per-landing CI,
because each takes more than two minutes.

``make netlist-test`` runs ``test_random_ffe::test_random_ffe_small_signals``,
with the testbench comparing every output against the model in every cycle.
``make netlist-x`` runs ``test_netlist_x::test_reset_from_x``. It drives only
the inputs, so every register starts at X, holds ``i_rst_n`` low for three
rising edges and checks that the control outputs (``o_tx_ready``,
``o_rx_valid``, ``o_link_up``, ``o_irq``, ``o_pready``, ``o_pslverr``,
``o_pi_code``, ``o_vga_code``, ``o_ctle_code`` and ``o_rate``) are known after
every edge, and that the five gated outputs and ``o_rate`` are low. It then
sends 60 random ADC and host words and checks the control outputs in every
cycle and the host words whenever ``o_rx_valid`` is high, counts the cycles
with an unknown DAC word and reads ``CTRL`` over APB. Both tests run in R106,
the rate after reset, so the upper half of the word and a rate change are not
exercised on the netlist.

The netlist of the two-rate RTL of 59140bb is described below.

.. table:: Synthesized 64-symbol top level (``make netlist``, slow corner before placement)

   ================================  ====================================
   Quantity                          Value
   ================================  ====================================
   Cells                             1,246,231
   Area                              167,421 um2
   Worst setup slack                 +463.3 ps
   Total negative slack              0.0 ps
   Yosys time, sum of the 54 runs    25.1 min
   Wall time of ``make netlist``     26.4 min
   Peak memory of one Yosys run      2.2 GB (``nt_mlse`` branch metrics)
   Peak memory of the timing         3.8 GB (OpenSTA)
   ================================  ====================================

The worst path starts at ``i_rst_n`` and runs through the reset buffers, which
ABC builds as a chain of 16-load buffers in the correlator of ``nt_adapt``,
into one of its flops.

The Icarus build of this netlist took about 100 s at a peak of about 13.5 GB,
and each simulation holds about 5.1 GB. The results are listed below.

.. table:: Netlist results (Icarus, 64-symbol top level of 59140bb)

   ===================================================  ======  =========================  ======================================
   Test                                                 Result  Target                     Run
   ===================================================  ======  =========================  ======================================
   ``test_netlist_x::test_reset_from_x``                pass    ``make netlist-x``         268 ns simulated in 907 s, 18.0 min
   ``test_random_ffe::test_random_ffe_small_signals``   pass    ``make netlist-test``      1,298 ns simulated in 5,804 s, 99 min
   ===================================================  ======  =========================  ======================================

The minutes are the wall time of the target, with the Icarus build in each.
``make netlist-test`` ran the command of the target on this netlist with the
testbench of 79a72bf, whose RTL differs from 59140bb in comments only. From X, every control output was known after the first
reset edge and stayed known, ``o_rate`` was low in reset, the host words were
known whenever ``o_rx_valid`` was high, no DAC word was unknown in the 60
cycles of traffic, and ``CTRL`` read its reset value. The simulation ran at
about 0.07 cycles per second beside a second one.

``test_random_ffe_small_signals`` compares every output with the model in
every cycle. A host word that is not valid has no defined value, so the
testbench checks only its upper half while ``o_rx_valid`` is low, bit by bit
and failing on X, and the whole word when it is valid. The lower half of
``o_rx_data`` is X in the netlist until the first valid word, which the port
allows, because it has no reset value. The netlist run shared the machine
with a run of the per-landing CI.
