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
its own logic. A flattened top level at a reduced word of 32 symbols is
synthesized for the netlist checks. Each unit is to be laid out on its own
with the stock OpenROAD flow, at full size where it has fewer than about
40,000 cells and at a reduced word otherwise. Section Layout lists the units
laid out so far and those that are not.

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
ports without a driver and maps the rest with the script above. The cone has
the full fan-out of the reset, so ABC buffers it as in the whole unit, but it
is mapped without the logic beside it. On the units synthesized both ways
(``nt_seq``, ``nt_dec``, ``nt_cdr``, ``nt_tx`` and ``nt_mon``) the cone gave
between 20.1 ps less and 155.3 ps more slack from ``i_rst_n`` than the whole
unit, so a cone figure is read with that error.

Results
-------

Every unit was synthesized and timed at full size by ``make synth
UNIT=<unit>``. ``nt_mlse`` was split into its ten modules, because its branch
metric module alone took 5.1 GB, and in one run it had passed 8.4 GB before
mapping. ``nt_ffe`` is one module and was mapped in one run. The results are
listed below, each with the commit whose RTL it was made from.

.. table:: Synthesis results at the slow corner before placement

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
that of OpenSTA. The 32-symbol top level took 42 minutes in Yosys beside a
layout and a synthesis,
``nt_rxfe`` 82 minutes, ``nt_mlse`` 45 minutes and the linked timing
4 minutes.

``nt_mlse`` was synthesized from 414e728, whose RTL is that of a0b8c50, by
``make synth UNIT=nt_mlse SPLIT=split``. Its earlier netlist of 2ecf214, made
before the lowest-candidate function of the compose and step modules moved
into the package, had 1,027,742 cells (141,225 um2) and the same worst path
and slack.

The ``nt_ffe`` netlist is older than a0b8c50, because its run takes
88 minutes, and its RTL has since changed only in form. The phase group became
the parameter ``PHASE_GROUP``, whose default is the former constant 16, and the
3:2 compressor levels of stages 2 and 3 became calls of one function with the
same logic. The mapping script of that run differs from the current one only
in the split option.

The linked top level was timed before the ``nt_mlse`` run above and was not
linked again. It joined the ``nt_mlse`` and ``nt_ffe`` netlists of 2ecf214,
the ``nt_rxfe`` netlist of 3259d5d, which is identical byte for byte to that
of a0b8c50, and the netlists of a0b8c50 for the other units.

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

Two-rate block at full size
---------------------------

The units of the two-rate block synthesized at 320 symbols with the current
constraints, in which ``i_rst_n`` is timed as an input, are listed below
(``make synth UNIT=<unit>``). The RTL is that of 1e5d02c, except ``nt_seq``,
which is that of 2a3151e, and each is the RTL of main in its unit. The last column is the worst slack from
``i_rst_n`` with its input delay of 300 ps. In every unit the worst path is
elsewhere, so timing the reset left each worst slack as it was.

.. table:: Synthesis at 320 symbols with the reset timed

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
outputs that it holds low in reset.

The lane reset was timed at full size on the same RTL, without ``nt_ffe``, as
below.

.. code-block:: sh

   make synth-reset RESET_CONES="nt_rxfe nt_lbdfe nt_mlse" \
     RESET_PINS="u_seq u_adapt u_tx u_rxfe u_lbdfe u_mlse u_dec u_cdr u_mon"

Every path starts at ``restart_r`` (91.2 ps clock-to-Q at the slow corner),
runs through an inverter, a buffer and the AND gate of the top level's
own logic to the reset inputs of the units (289.7 ps), and then through the
buffer tree of each unit to its flops. The worst slack per unit is listed
below. ``nt_cdr`` takes the lane reset at ``i_lane_rst_n``.

.. table:: Lane reset from ``restart_r`` to the flops of each unit (``make synth-reset``)

   ==========  ==================================  ===========
   Unit        Netlist                             Worst slack
   ==========  ==================================  ===========
   nt_seq      whole, 320                          +2,404.6 ps
   nt_adapt    whole, 320                          +2,236.3 ps
   nt_tx       whole, 320                          +2,247.8 ps
   nt_rxfe     reset cone, 320                     +2,287.7 ps
   nt_lbdfe    reset cone, 320                     +2,574.3 ps
   nt_mlse     reset cone, 320                     +2,505.0 ps
   nt_dec      whole, 320                          +2,543.3 ps
   nt_cdr      whole, 320                          +2,273.1 ps
   nt_mon      whole, 320                          +2,171.7 ps
   nt_ffe      reset cone, 64, alone               +2,437.8 ps
   ==========  ==================================  ===========

The worst path of the lane reset to a block output ends at ``o_tx_ready``
with +2,042.2 ps. The reset cone of ``nt_ffe`` at 320 symbols was not finished,
because the memory pass, which maps its delay arrays to flops before the cone
is cut, did not end within 17 minutes at 6.7 GB beside the layouts, so
``nt_ffe`` is not linked. Its cone holds the valid pipeline and the tap
tail, whose widths do not depend on ``N_SYM``, and at 32 and 64 symbols it
has the same 328 flops and the same slack from ``i_rst_n``, timed alone with
the input delay of 300 ps, which is later than the 289.7 ps at which the lane
reset reaches the other units.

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

Layout
======

Method
------

``make pnr`` runs the stock OpenROAD flow on every unit, one at a time, from
one configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/constraint.sdc``). The flow synthesizes the unit again with its own
script, places it at 45 % utilization (lower for the two port-limited units
below), builds the clock tree, repairs setup and hold at the slow (WC) and
fast (BC) corners and routes it. Hold is repaired to a margin of 20 ps
(``HOLD_SLACK_MARGIN``), because the routed wires of a path to an output can
take about 10 ps of hold slack after the last repair, which runs on the
global routes. At the end of
the flow ``syn/pnr/corners.tcl`` counts the routed signal nets, reports the
worst setup and hold slack at each corner with the extracted parasitics, the
port hold slack against each corner's own figures and the insertion delay of
the clock tree (Section Constraints), and
``make pnr-report`` prints the figures with ``syn/pnr/report.py``, which fails
on a missing report or section and on any miss of the targets below.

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

The insertion delays are those of the routed ``nt_seq`` of 41cf571 (219
flops, three buffer levels), the smallest tree of any unit, whose root is the clock port of
the unit. Its earliest flop clock bounds the launch of an input from below, so
the input figure is the pessimistic one for every neighbour. For an output the
deeper tree of a larger neighbour is the pessimistic side, and the trees of the
larger layout forms are deeper: the 32-symbol ``nt_mon`` (3,818 flops, four
levels) reaches 304.3 ps at WC and 218.4 ps at BC after clock tree synthesis.
The output figure therefore assumes a neighbour whose flops are clocked no
later than those of ``nt_seq``, which holds where the clock ports of the units
are balanced for equal insertion at the flops. With the figure of the
``nt_mon`` tree (-328.1 ps at both corners), the hold repair of ``nt_seq``
reaches its buffer limit with -137.5 ps left on its outputs. ``syn/pnr/corners.tcl``
reports the insertion delay of every layout, and Section Results lists them.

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
and the pin placement stops with an error there. A die sized for the ports
of ``nt_regs`` on M4 and M5 alone (10 %, a side of 139.6 um) ran out of memory
in detailed routing, so the pins of both units are placed on M4 and M6 at the
left and right edges and on M5 and M7 at the top and bottom, at a lower
utilization. The two upper layers add 0.75 times the slots per micron of edge,
which lets the die shrink to a third of the area with the same share of spare
slots. Their cells are not changed. The two units are listed below.

.. table:: Pin placement of port-limited units

   ==========  =====  ==========  ===========  =====  ========
   Unit        Pins   Layers      Utilization  Slots  Die side
   ==========  =====  ==========  ===========  =====  ========
   nt_regs     5,434  M4 to M7    32 %         5,776  80.9 um
   nt_cdr      4,624  M4 to M7    27 %         5,424  76.0 um
   ==========  =====  ==========  ===========  =====  ========

The ``nt_regs`` row is its 160-symbol layout. At 320 symbols it has 5,477
ports.

Forms
-----

A unit with more than about 40,000 cells at full size is laid out in a
reduced form, which keeps every stage of the unit and shortens the run. The
form is set by ``N_SYM`` and, where the structure needs it, by a further
parameter (``PNR_UNITS`` in the Makefile lists both). The forms are given
below with the full-size cell counts of the synthesis results.

.. table:: Layout forms

   ==========  ==================  ==========================================
   Unit        Cells at full size  Layout form
   ==========  ==================  ==========================================
   nt_regs     10,540              full
   nt_seq      1,236               full
   nt_adapt    70,113              32 symbols
   nt_rxfe     183,805             20 symbols in 4 slices (``N_SLICE`` 4)
   nt_dec      3,781               full
   nt_cdr      4,972               full
   nt_mon      67,149              32 symbols
   nt_tx       50,591              32 symbols
   nt_lbdfe    416,260             12 symbols in two segments (``SEG`` 6)
   nt_mlse     about 960,000       4 symbols in one block (``BLK`` 4)
   nt_ffe      about 1,100,000     4 symbols in one group (``PHASE_GROUP`` 4)
   ==========  ==================  ==========================================

``nt_rxfe`` keeps five symbols per slice, as at full size, and every stage.
Its 32 slices cannot be kept, because each slice costs about 1,370 cells, so
32 slices at one symbol each are 73,784 cells. The slice gain re-centering
runs from the gain register of every slice through the sum of the gain
deviations to the gain of every slice, so its length follows the number of
slices and not the symbols per slice. The table below gives its slack before
placement (``make synth UNIT=nt_rxfe``). The layout of the 4-slice form
therefore does not time this path at its full length, which is timed before
placement only.

.. table:: Slice gain path of ``nt_rxfe`` before placement

   =======  ======  ========  =================  =========  ===========
   Symbols  Slices  Commit    Path               Cells      Worst slack
   =======  ======  ========  =================  =========  ===========
   160      32      a0b8c50   one cycle          183,805    +369.5 ps
   32       32      a0b8c50   one cycle          73,784     +346.0 ps
   160      32      36f837c   sum to mean        182,939    +1,243.7 ps
   160      32      36f837c   mean to the gains  182,939    +1,642.3 ps
   32       32      36f837c   sum to mean        73,331     +1,176.2 ps
   32       32      36f837c   mean to the gains  73,331     +1,625.0 ps
   =======  ======  ========  =================  =========  ===========

Since 36f837c the mean deviation of the gains is registered one cycle before
it is taken from every gain (Receive Front End document, section Gain
re-centering), so the sum over the slices and the move of every slice fall in
separate cycles. The worst path of the unit is then elsewhere (+674.6 ps at
full size and +958.2 ps at 32 symbols, from the window restart flop through a
chain of buffers to an accumulator flop, a chain that placement rebuilds as a
tree). The two re-centering paths were timed on the same netlists with a
short OpenSTA script of the same constraints.

Results
-------

The layouts made with the current constraints are listed below (``make
pnr-report UNIT=<unit>``, with ``PNR_SIZE`` and ``PNR_PARAMS`` for a reduced
form, for example ``PNR_SIZE=4 PNR_PARAMS="BLK 2"`` for ``nt_mlse``). Slack is
given in picoseconds at 3011.8 ps, the commit is that of the RTL of the unit,
and the run time is that of the flow on two threads beside simulations.

.. table:: Layout results with the current constraints

   ==========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  =========
   Unit        Form              RTL      Routed nets  DRC  WC setup  WC hold  BC setup  BC hold  Cells   Insertion
   ==========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  =========
   nt_seq      full              2a3151e  2,359        0    +1,574.7  +23.3    +1,674.8  +10.3    2,417   126.9
   nt_tx       32                ece4469  13,469       0    +1,439.4  +43.1    +1,679.4  +1.7     14,058  143.6
   nt_lbdfe    12, SEG 6         ece4469  50,036       0    +429.6    +39.6    +1,502.6  +8.9     51,974  279.2
   nt_cdr      full              21a4b8f  13,229       0    +1,167.0  +49.7    +1,831.1  +4.7     12,965  131.9
   nt_dec      full              ece4469  12,536       0    +1,312.4  +51.6    +1,528.3  +2.4     11,745  134.5
   nt_mlse     4, BLK 2          ece4469  27,195       0    +836.5    +50.8    +1,675.3  +4.5     28,365  189.6
   nt_rxfe     20, N_SLICE 2     ece4469  33,199       0    +1,125.6  +52.6    +1,888.3  +9.4     33,802  200.0
   ==========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  =========

The last column is the largest insertion delay of the clock tree at WC, in
picoseconds. Every row meets the targets. The port hold slack against each
corner's own figures (Section Constraints) is positive in every row, and its
smallest value is that of ``nt_tx`` at BC, +53.6 ps on an input.

``nt_cdr`` is the unit that keeps its phase through the lane reset
(21a4b8f), with its pins on M4 to M7 (Section Constraints), and ``nt_seq`` is
the unit of the recovery RTL (2a3151e). A run of the first form of that RTL
(41cf571), with the hold repaired to a margin of 0, met every target but BC
hold (-10.5 ps on ``o_rollbacks[3]``), which the margin of 20 ps removed. ``nt_tx``, ``nt_dec``
and ``nt_mlse`` were laid out from ece4469. The ``nt_dec`` and ``nt_mlse`` RTL
of ece4469 is that of 1e5d02c, and ``make eqy UNIT=nt_tx REV=1e5d02c
PNR_SIZE=32`` proves the ``nt_tx`` RTL of the two commits equivalent at the
form (354 partitions, 141 s).

``nt_lbdfe`` was laid out from ece4469, whose ``nt_lbdfe`` RTL is that of
1e5d02c, with an output minimum of -328.1 ps, which is harder on hold than the
current -146.0 ps, and with the hold margin at 0. ``syn/pnr/corners.tcl``
timed the routed design against the current constraints (``NT_RETIME``).
Against its own constraints the layout had -49.4 ps of BC hold on
``o_dec[8]``. The hold repair after clock tree synthesis inserted 7,462
buffers in ``nt_lbdfe`` and 508 in ``nt_tx``.

``nt_rxfe`` was laid out from ece4469, whose saturation counter the RTL of
main writes with a named next value. ``make eqy UNIT=nt_rxfe REV=ece4469
PNR_SIZE=20 PNR_PARAMS="N_SLICE 2"`` was stopped after 10 minutes on its first
multiplier partitions, so the row is not shown to be of the RTL of main.

The other forms have no finished layout with the current constraints.
``nt_ffe`` (4 symbols, ``PHASE_GROUP`` 4) was placed from ece4469 with the
output minimum of -328.1 ps, its clock tree built (five buffer levels) and its
hold repaired with 5,931 buffers, but its detailed routing was ended in its
second iteration with 8,082 violations to free memory for the other forms. A
first run of ``nt_mon`` (32) was stopped by the kernel for memory in detailed
routing beside two other routes. A second run of ``nt_mon`` and a run of
``nt_regs``, both from main, had not finished detailed routing when the runs
ended, and ``nt_adapt`` was not started.

The layouts below were made with the earlier constraints, a minimum delay of
+350 ps on every port and no driving cell or load, and their hold figures do
not carry over to the current constraints.

.. table:: Layout results

   ==========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  ========
   Unit        Form              Commit   Routed nets  DRC  WC setup  WC hold  BC setup  BC hold  Cells   Area um2
   ==========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  ========
   nt_seq      full              159ab63  2,051        0    +1,566.3  +89.1    +1,677.5  +36.3    2,099   255
   nt_dec      full              2ecf214  6,377        0    +1,626.0  +77.1    +2,000.2  +32.4    6,098   704
   nt_cdr      full              7db54ca  9,133        0    +1,396.2  +88.2    +1,933.0  +39.1    9,060   1,052
   nt_mon      32                2ecf214  32,869       0    +745.6    +69.0    +1,295.6  +23.8    33,617  4,400
   nt_tx       32                21034e3  13,252       0    +1,650.5  +74.0    +1,711.4  +30.5    13,873  1,686
   nt_lbdfe    32                21034e3  27,026       0    +700.6    +32.0    +1,622.4  +10.7    27,869  4,261
   nt_lbdfe    12, SEG 6         31f08ac  40,143       0    +669.6    +43.1    +1,616.9  +11.9    42,076  5,720
   nt_adapt    32                219c3b0  36,948       0    +858.6    +43.4    +1,599.5  +13.0    37,822  5,096
   nt_adapt    32                ec343eb  42,396       0    +649.2    +45.4    +1,617.9  +15.7    43,366  5,770
   nt_rxfe     20, N_SLICE 4     83f7c50  31,582       0    +1,244.9  +48.0    +1,993.0  +17.0    32,266  4,115
   nt_mlse     4, BLK 4          6e55dde  27,938       0    +896.3    +39.2    +1,710.4  +12.2    29,131  3,719
   nt_regs     full              ec4cef6  26,954       0    +752.0    +96.8    +1,281.5  +41.3    23,256  2,255
   nt_ffe      4, PHASE_GROUP 4  414e728  31,211       0    +1,858.6  +40.2    +2,128.0  +7.6     33,223  5,046
   ==========  ================  =======  ===========  ===  ========  =======  ========  =======  ======  ========

Every unit in the table meets the targets. The table is of release 1.0,
except the second ``nt_lbdfe`` and ``nt_adapt`` rows. The second ``nt_adapt``
row is the unit with the DFE span rule and the paced drain of a pending MLSE
switch, from ec343eb, whose ``nt_adapt`` RTL is that of main (41,896 cells at
synthesis, 4 threads, 59 minutes, 12.8 GB peak). Its worst setup path at the
slow corner ends at the step strobe of the update engine. The second
``nt_lbdfe`` row is the two-tap unit laid out at 12
symbols in two segments of 6 (37,888 cells at synthesis, 42,076 with the
tap, filler and buffer cells of the layout). The first ``nt_lbdfe`` row is
the one-tap unit of release 1.0. Two earlier runs of the two-tap form at
45 % utilization did not finish: one was stopped for memory in detailed
routing, and the other still had 8,190 violations in its second iteration
when it was stopped. Its 16 sub-chains and 16:1 seed mux per segment are
dense in M2 and M3, so the form is laid out at 35 % with a placement density
of 0.45 (``UTILIZATION_nt_lbdfe_12`` and ``PLACE_DENSITY_nt_lbdfe_12`` in
``syn/pnr/config.mk``). Detailed routing went from 10,783 violations after
its first iteration to 0. The worst setup path at the slow corner ends at a
threshold register of the pre-cell, and the worst hold paths at the feedback
registers. ``nt_cdr`` was laid out again with
the eye qualifier of its lock detector (``nt_cdr_eye``) at 3 threads in 21
minutes. The RTL of ``nt_dec`` and ``nt_rxfe`` is the same in the release
revision as in the commit it was laid out from. ``nt_seq`` was laid out from
159ab63, the release RTL of the unit, with the asymmetric fit window, the fit
check in CDR acquisition and the MSE fault cleared on entry to a stage. A
layout of 165dfef, before that clear, had also met every target. ``nt_adapt`` was laid out
again from 219c3b0, whose ``nt_adapt`` RTL is the release RTL. In the others,
later changes left the following files different: ``nt_cdr_loop.sv`` (one
saturation function), the ``nt_mlse`` compose and step modules with their
package (one lowest-candidate function), ``nt_pkg.sv`` (reset set and detector
depth) for ``nt_tx`` and ``nt_lbdfe``, and ``nt_regs_pkg.sv`` for ``nt_mon``.
These units were not laid out again after those changes, and Section
Equivalence of layout revisions compares their RTL at the two commits.
``nt_tx`` and
``nt_lbdfe`` were laid out before the corner report joined the flow, so
``syn/pnr/corners.tcl`` was run on their finished layouts through the flow's
``run`` target.

The worst setup path of ``nt_mon`` runs from the ``i_pattern`` input to the
``o_lol`` output with no flop in the unit, so both port delays apply to it.
The worst setup path of ``nt_rxfe`` ends at the offset and gain product of a
symbol, and that of ``nt_mlse`` at the expected levels.

``nt_ffe`` in one 4-symbol phase group was laid out in its third attempt,
from 414e728, whose ``nt_ffe`` RTL is the release RTL. The first two attempts
at 45 % utilization and a placement density of 0.55 did not finish detailed
routing: the first was stopped in its second iteration, and the second still
had 2,328 violations after its fourth iteration. The multiplier array of the
phase group is dense in M2 and M3, so the third attempt sizes the die for
routing, at 30 % utilization with a placement density of 0.36
(``UTILIZATION_nt_ffe_4`` and ``PLACE_DENSITY_nt_ffe_4`` in
``syn/pnr/config.mk``). Global routing then had no overflow (35 % of M2 and
30 % of M3 in use), and detailed routing went from 9,750 violations after its
first iteration to 0 after its fifth. The worst setup path at the slow corner
ends at a flop of the second adder stage, and the worst hold paths at the
coefficient pipeline.

``nt_rxfe`` was laid out again from 83f7c50, with the mean gain deviation
registered before re-centering. Its first run was stopped in detailed routing,
and the flow went on from the saved global routing, so its run time in the
table below adds the two runs. Detailed routing took 79 minutes of the second.

``nt_regs`` was laid out again with the preset ladder from ec4cef6, with the
pins on M4 to M7 at 32 % as before. Its worst setup paths end at the
committed-bank outputs, so both port delays apply to them. The earlier layout
from 39eba6d had needed three attempts: the first (45 %) stopped in pin
placement with the error above, and the detailed router of the second (10 %)
ran out of memory in its first iteration at 11.4 GB.

The run time and the peak memory of each layout are listed below, for
planning further runs.

.. table:: Layout runs

   ==========  =======  ==========  ===========
   Unit        Threads  Run time    Peak memory
   ==========  =======  ==========  ===========
   nt_seq      2        8 min       1.6 GB
   nt_dec      2        24 min      2.2 GB
   nt_cdr      2        40 min      3.4 GB
   nt_mon      4, 2     105 min     9.1 GB
   nt_tx       4        28 min      4.9 GB
   nt_lbdfe    4        98 min      9.3 GB
   nt_lbdfe    5        63 min      14.7 GB
   nt_adapt    3        87 min      11.0 GB
   nt_rxfe     3        103 min     9.2 GB
   nt_mlse     3        73 min      8.8 GB
   nt_regs     2        103 min     6.9 GB
   nt_ffe      4        131 min     14.1 GB
   ==========  =======  ==========  ===========

Equivalence of layout revisions
-------------------------------

A layout made from an older commit stands for the final RTL when the RTL of
the unit at that commit is equivalent to the final RTL at the size and
parameters of the layout form. ``make eqy`` checks this with eqy, for example
as below.

.. code-block:: sh

   make eqy UNIT=nt_mlse REV=6e55dde PNR_SIZE=4 PNR_PARAMS="BLK 4"

The target extracts ``rtl/`` of the commit with ``git archive`` into
``build/eqy`` and reads that revision and the working tree with the slang
front end of Yosys, without assertions (``syn/eqy.eqy``). Only the ports and
the flop outputs keep their names, so eqy matches the two designs at their
ports and state and proves each partition of logic between them. A partition
is tried by SAT induction to depth 5 with a limit of 600 s and then by
SymbiYosys (smtbmc with bitwuzla, depth 5, 1,800 s). A partition that neither
strategy proves fails the check, and so does a run that stops on an error.
The runs used 2 threads beside two layouts in detailed routing.

The results are listed below, against the RTL of 414e728, which is that of
a0b8c50. In every run each port and flop of one revision matched one of the
other, and the SAT strategy proved every partition. The run time is the wall
time of eqy.

.. table:: Layout revisions against the final RTL (``make eqy``)

   ==========  ==========  =============  ==========  ======  ========
   Unit        Form        Layout commit  Partitions  Result  Run time
   ==========  ==========  =============  ==========  ======  ========
   nt_dec      full        2ecf214        329         pass    24 s
   nt_cdr      full        7db54ca        88          pass    46 s
   nt_mon      32          2ecf214        2,931       pass    781 s
   nt_tx       32          21034e3        354         pass    222 s
   nt_lbdfe    32          21034e3        1,056       pass    89 s
   nt_mlse     4, BLK 4    6e55dde        463         pass    62 s
   nt_mon      32          2ecf214        2,931       pass    1,767 s
   nt_regs     full        ec4cef6        319         pass    68 s
   nt_regs     full        ec4cef6        319         pass    121 s
   ==========  ==========  =============  ==========  ======  ========

The last row compares against the release RTL, after the fit window of
``nt_preset_pkg.sv`` became asymmetric, which ``nt_regs`` does not use. The
second ``nt_mon`` row is the check run again on c9f8232, after the preset
ladder added register fields to ``nt_regs_pkg.sv``, beside two layouts and a
synthesis. The ``nt_regs`` row compares its new layout revision with the
release RTL, which differs from it only by a constant of ``nt_preset_pkg.sv``
that ``nt_regs`` does not use. The layouts of these seven units therefore
stand for the release RTL. The files of
``nt_dec`` are the same at both commits. A result holds for the RTL it was run
on, so a unit is checked again after any later change to a file in its list,
such as ``nt_regs_pkg.sv`` for ``nt_mon``.

A first run that kept the names of every wire failed 37 partitions of
``nt_mlse``. The add-and-select loop of the step module assigns its candidate
sums again for every block and state, and eqy matched that variable at its last value
and cut the partitions that read an earlier one. A copy of the final RTL with
one comparison of the lowest-candidate function changed, so that a tie selects
the higher index, failed the ``nt_mlse`` check in 56 partitions.

An earlier layout of ``nt_adapt``, from 6e55dde, was made before the
adaptation engine visited its first group in the cycle in which the closed
sums arrive. Its check at 32 symbols against the final RTL failed in 5 of
1,302 partitions (the group and step registers of the engine) in 619 s, so
the unit was laid out again from 219c3b0, whose ``nt_adapt`` files are those
of the release. The same check run between 414e728 and itself (``make eqy
UNIT=nt_adapt REV=414e728 PNR_SIZE=32``) passed in 1,302 partitions in 854 s.

Larger forms
------------

Every unit has a finished layout in the form above. The smallest forms that
keep the full word of a slice, block or phase group are larger than the forms
laid out: 32 symbols for the 32 slices of
``nt_rxfe`` (73,784 cells in ``make synth``), one 16-symbol block of
``nt_mlse`` (89,700 cells) and one 16-phase group of ``nt_ffe`` (111,276 cells
in the flow's own synthesis). At the 0.3 GB per thousand cells that detailed
routing took here, they would need about 22 to 33 GB, against the 24 GB of a
machine that also runs synthesis and simulation.

Two-rate forms
--------------

The block carries both rates at 320 symbols, so every layout form must keep
the rate muxes, and its word must leave both rates legal: a multiple of
twice the DFE segment, the MLSE block and the slice count of the form. The
forms of the earlier table that break this rule change as listed below. The
others keep their form.

.. table:: Layout forms of the two-rate block

   ==========  ===========================================  ========================================
   Unit        Form                                         Reason
   ==========  ===========================================  ========================================
   nt_mlse     4 symbols in blocks of 2 (``BLK`` 2)         one block per word leaves R106 no block
   nt_rxfe     20 symbols in 2 slices (``N_SLICE`` 2)       5 samples per slice in R106, 10 in R212
   nt_lbdfe    12 symbols in two segments (``SEG`` 6)       unchanged, one segment per half
   ==========  ===========================================  ========================================

``nt_mlse`` is laid out in smaller blocks rather than by sub-module, and the
tail rate mux is part of the form. The two-rate forms laid out with the
earlier constraints are listed below (``make pnr-report``), at the same
targets as the earlier table.

.. table:: Layout results of the two-rate block

   ==========  =======  ============  ===  =========  ========  =========  ========  ======  ======
   Unit        Commit   Routed nets   DRC  WC setup   WC hold   BC setup   BC hold   Cells   Time
   ==========  =======  ============  ===  =========  ========  =========  ========  ======  ======
   nt_mlse     98973f0  27,054        0    +850.6     +49.0     +1,674.8   +16.5     28,225  36 min
   nt_lbdfe    1617bee  40,620        0    +622.3     +41.0     +1,590.2   +12.9     42,562  44 min
   ==========  =======  ============  ===  =========  ========  =========  ========  ======  ======

``nt_mlse`` ran on three threads and ``nt_lbdfe`` on four, beside simulations
and a synthesis. The ``nt_lbdfe`` form has 37,950 cells at synthesis and
42,562 with the tap, filler and buffer cells of the layout. The ``nt_mlse`` and
``nt_lbdfe`` RTL of both commits is that of the two-rate block. The other units
were not laid out in their two-rate RTL.

At full size the 320-symbol ``nt_lbdfe`` was synthesized split into its
modules and timed together, because the single run was stopped by the
machine's memory at 8.9 GB: 856,431 cells, 105,057 um2 and +803.2 ps at the
slow corner, with a peak of 8.0 GB in its largest module and 34 minutes. Its
worst path runs from a sub-chain register of segment 28 through the upper
tree, the root and the rate mux into the seed register, and the group-0
pre-cell chain follows at +850.2 ps. The select cell alone has 137,857 cells
and +516.4 ps. The pre-cell groups are five of seven segments and one of
five.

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
   ``test_random_ffe::test_random_ffe_small_signals``   fail    ``make netlist-test``      14 ns simulated in 2 s, 1.1 min
   ===================================================  ======  =========================  ======================================

The minutes are the wall time of the target, with the Icarus build in
``make netlist-x``. From X, every control output was known after the first
reset edge and stayed known, ``o_rate`` was low in reset, the host words were
known whenever ``o_rx_valid`` was high, no DAC word was unknown in the 60
cycles of traffic, and ``CTRL`` read its reset value. The simulation ran at
about 0.07 cycles per second beside a second one.

``test_random_ffe_small_signals`` stops in the first cycle after the bench
starts, with ``o_rx_valid`` low, because the testbench converts all of
``o_rx_data`` to an integer in every cycle to check that its upper half is
zero in R106. In the netlist the lower half of ``o_rx_data`` is X until the
first valid word, which the Lane Interface Specification allows, because the
port has no reset value, and the upper half is zero. The RTL simulations are
two-state and never show this.
