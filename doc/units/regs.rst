.. ============================================================================
.. regs.rst : register unit nt_regs
.. ============================================================================

================
Register Unit
================

.. sectnum::

Design
======

``nt_regs`` is the APB4 slave of the lane. It holds every RW register of the
map, the interrupt status and enables, the shadow and committed coefficient
banks, and the read path to the status, banks, slices and monitor tables owned
by other units. The register map, the access types and the bank layout are
those of the Nitre-DSP Lane Interface Specification, sections APB4, Interrupt,
Banks, Requests that meet and Register map.

The unit is built from four modules:

1. ``nt_regs_apb`` runs the handshake. It captures the read data and the error
   response at the end of the setup phase, checks the address, and merges the
   write data with the current register value by byte strobe.
2. ``nt_regs_bank`` holds the shadow and committed banks, the commit hold, and
   the preset flag and index with the preset load.
3. ``nt_regs_rate`` holds the rate in force and runs the rate change.
4. ``nt_regs`` decodes the map. The RW registers are kept as a table of 32-bit
   words with a reset value and a write mask each, so unlisted bits are never
   stored and read as zero. The fields reach the units through ``cfg_t``.

The register field types, the word addresses and the table of RW registers are
in the package ``nt_regs_pkg``. The preset ladders, one per rate, are in the
package ``nt_preset_pkg``.

Ports
=====

The ports of ``nt_regs`` are listed below. ``N_SLICE`` defaults to 32.

.. table:: nt_regs ports

   =======================  ===  ===========================  ==============================================
   Name                     Dir  Type                         Function
   =======================  ===  ===========================  ==============================================
   ``i_clk``                in   logic                        DSP clock
   ``i_rst_n``              in   logic                        synchronous reset, active low
   ``o_rate``               out  ``rate_e``                   rate in force, reset R106
   ``o_rate_busy``          out  logic                        rate change in progress
   ``o_restart``            out  logic                        lane reset cycle of a rate change
   ``o_tx_open``            out  logic                        host transmit handshake open
   ``i_psel``               in   logic                        APB4 select
   ``i_penable``            in   logic                        APB4 enable
   ``i_pwrite``             in   logic                        APB4 write
   ``i_paddr``              in   12 bits                      APB4 byte address
   ``i_pwdata``             in   ``word_t``                   APB4 write data
   ``i_pstrb``              in   4 bits                       APB4 write strobes
   ``i_pprot``              in   3 bits                       APB4 protection, ignored
   ``o_prdata``             out  ``word_t``                   APB4 read data
   ``o_pready``             out  logic                        APB4 ready
   ``o_pslverr``            out  logic                        APB4 error response
   ``o_irq``                out  logic                        interrupt
   ``o_cfg``                out  ``cfg_t``                    fields of the RW registers
   ``o_cmd``                out  ``cmd_t``                    ``SEQ_RESTART``, ``CLR_CNT``, ``CHK_RESEED``
   ``i_sts``                in   ``sts_t``                    status, counters and event pulses
   ``i_restore``            in   logic                        restore request of the sequencer
   ``i_fallback``           in   logic                        fallback request of the sequencer
   ``o_commit``             out  logic                        live bank load: host commit or preset load applied
   ``i_preset_load``        in   logic                        preset load of the sequencer
   ``i_search``             in   logic                        preset search active, for ``SEQ_STATUS``
   ``o_preset``             out  logic                        preset flag
   ``o_preset_applied``     out  logic                        preset load applied, zeroes the integrator
   ``o_commit_bank``        out  ``bank_t``                   committed bank at the end of the cycle
   ``i_live``               in   ``bank_t``                   live bank of ``nt_adapt``
   ``i_lastgood``           in   ``bank_t``                   last-good bank of ``nt_adapt``
   ``o_slice_wr_offset``    out  logic                        write of a slice offset
   ``o_slice_wr_gain``      out  logic                        write of a slice gain
   ``o_slice_index``        out  5 bits                       slice written
   ``o_slice_offset``       out  ``ofs_t``                    offset written
   ``o_slice_gain``         out  ``gain_t``                   gain written
   ``i_slice_offset``       in   ``ofs_t [N_SLICE-1:0]``      live slice offsets
   ``i_slice_gain``         in   ``gain_t [N_SLICE-1:0]``     live slice gains
   ``i_slice_lg_offset``    in   ``ofs_t [N_SLICE-1:0]``      last-good slice offsets
   ``i_slice_lg_gain``      in   ``gain_t [N_SLICE-1:0]``     last-good slice gains
   ``i_eye``                in   ``word_t [63:0]``            eye scanner counts
   ``i_burst``              in   ``word_t [15:0]``            burst histogram counts
   =======================  ===  ===========================  ==============================================

``cfg_t`` carries the active profile only, selected by ``CTRL.PROFILE``, with
its CDR fields from ``PROF_CDR[p]`` in R106 and ``PROF_CDR212[p]`` in R212,
and the VGA target in force in ``adapt_ctrl.vga_target``. ``cfg_t.ctrl.rate``
is the requested rate, which no unit uses; the units take ``o_rate``. The INT_STATUS bits
ROLLBACK and FALLBACK are set from ``i_restore`` and ``i_fallback``, and
COMMIT_DONE from a host commit applied (section `Commit`_). The other bits are
set by the pulses in ``i_sts.events``. Every pulse sets its bit at the end of its cycle.

Access timing
=============

Let the setup phase of an access be in cycle t - 1 and its access phase in
cycle t. Outside the lane reset cycle of a rate change the unit has no wait states, so
every access phase lasts one cycle.
Every write acts at the end of cycle t, including the commands and slice
writes, so an access that starts in cycle t + 1 already sees its effect. The
effect of each kind of access is listed below.

.. table:: Effect of an access with its access phase in cycle t

   ==============================  ==================================================================
   Access                          Effect
   ==============================  ==================================================================
   read                            data of the end of cycle t - 1 on ``o_prdata`` in cycle t
   error (unmapped or RO write)    ``o_pslverr`` high in cycle t, no state changes
   RW register write               new value from cycle t + 1
   INT_STATUS write                bits written as one cleared at the end of cycle t
   CMD write                       ``o_cmd`` bit high in cycle t only
   SLICE write                     ``o_slice_wr_offset`` or ``o_slice_wr_gain`` high in cycle t
   CMD.COMMIT                      host commit applied in cycle t + 1, or t + 2 when held, or after
                                   a rate change (section `Rate change`_)
   ==============================  ==================================================================

``o_prdata`` and ``o_pslverr`` are zero outside access phases. Write data is
merged per byte lane with the register value of cycle t. A write whose strobes
are all zero changes nothing and gets no error.

``o_pready`` is a register that reset clears and the first clock edge with
``i_rst_n`` high sets, so it is low in every reset cycle and high from the
first cycle after reset. The read capture has no reset, so an access whose
setup phase falls in the last reset cycle completes in the first cycle after
reset with the reset values of the registers. An access phase that meets a
reset cycle is stretched, and it keeps its captured data until ``o_pready``
rises. ``o_pready`` is also low in the lane reset cycle of a rate change
(``o_restart`` high), so that no SLICE write, command or read of a unit's
status is taken while the units behind it are in reset. An access phase in
that cycle captures the read data again and completes in the next cycle.

Commit
======

A write of one to ``CMD.COMMIT`` in cycle t is registered, so the request
has a whole cycle to fan out to every bank flop. A host commit is applied in
the cycle in which the unit loads the committed bank from the shadow bank,
which is cycle t + 1 unless the commit is held. ``nt_regs_bank`` shows it on
``o_host_commit``. ``o_commit`` of ``nt_regs`` is the load strobe of the live
bank. It is high in every cycle with a host commit applied, so the committed
and live banks take the new set at the same clock edge, and also with a
preset load (section `Preset load`_). If ``i_restore`` or ``i_fallback`` is
high in cycle t + 1, the commit is held: no host commit is applied, the
committed bank keeps its old value for the restore or fallback, and
``STATUS.COMMIT_PEND`` is high in cycle t + 2. The commit is applied in cycle
t + 2. If the sequencer raised a restore or fallback again in
that cycle, the commit would stay held until the first free cycle, and an
assertion flags this case. A rate change holds every commit due while
``o_rate_busy`` is high (section `Rate change`_).

The shadow bank cannot change between the write and the commit, because the
next access phase is in cycle t + 2 at the earliest and a SHADOW write acts at
the end of its access phase. A held commit applied in cycle t + 2 therefore
copies the shadow bank of cycle t + 1, and a SHADOW write in that access phase
lands in the shadow bank only. The cycles of a commit that meets a restore are
listed below.

.. table:: Commit meeting a restore (CMD.COMMIT access phase in cycle t)

   =====  =========  ============  ===========  ===================
   Cycle  Sequencer  ``o_commit``  COMMIT_PEND  Live bank at end
   =====  =========  ============  ===========  ===================
   t + 1  restore    0             0            restored set
   t + 2  none       1             1            committed set
   t + 3  none       0             0            committed set
   =====  =========  ============  ===========  ===================

``o_commit_bank`` is the committed bank as it stands at the end of the cycle,
so it is the shadow bank while a host commit is applied, the next preset while
a preset load is applied and the committed bank otherwise. ``nt_adapt`` reads
it for a commit, a restore and a fallback alike. INT_STATUS.COMMIT_DONE is set
at the end of the cycle in which a host commit is applied, and the preset
flag is cleared then. The rules of this section that name a host commit never
apply to a preset load.

Preset load
===========

The preset flag, the preset index i and the load follow the Nitre-DSP Lane
Interface Specification, sections Presets and Requests that meet. A load
request on ``i_preset_load`` in cycle t is applied in that cycle, without a
register stage, because the sequencer drives it from a flop. It is applied
when the flag is set, no host commit is applied or held in cycle t and
``i_restore`` is low, and dropped otherwise. An applied load drives
``o_commit_bank`` with preset P((i + 1) mod 3), loads the committed bank and
i at the end of cycle t, and raises ``o_preset_applied``, which ``nt_top``
adds to the fallback bit of the snapshot command of ``nt_cdr`` so that the
integrator is zeroed. ``o_commit`` is high with an applied load unless
``i_fallback`` is high, because a fallback already loads the live and
last-good banks from ``o_commit_bank``. A load is not a host commit applied,
so it sets no COMMIT_DONE and leaves the flag set.

The flag and i select the VGA target in force, and they appear in ``SEQ_STATUS``
with ``i_search``. The cycles of a load that ends the last try at a preset
are listed below, for a CDR timeout decided by the sequencer in cycle d. A try
that ends in STAGE0, STAGE1 or TRACK gives the same cycles from d + 1.

.. table:: Preset load after the last try (decision in cycle d)

   =====  =========  ============  ==============  ====================
   Cycle  Sequencer  ``o_commit``  Preset index    Live bank at end
   =====  =========  ============  ==============  ====================
   d      CDR        0             i               adapting
   d + 1  SIGDET     1             i               P((i + 1) mod 3)
   d + 2  SIGDET     0             (i + 1) mod 3   P((i + 1) mod 3)
   =====  =========  ============  ==============  ====================

Rate change
===========

``nt_regs_rate`` holds the rate in force, a phase (RUN, DRAIN or RESTART) and
a cycle count, and follows the Nitre-DSP Lane Interface Specification,
sections Line rate, Rate change and Requests during a rate change. In RUN it
compares ``CTRL.RATE`` with the rate in force in every cycle and enters DRAIN
at the end of a cycle in which they differ. DRAIN lasts ``TX_LATENCY``
cycles. At the end of its last cycle the rate in force loads ``CTRL.RATE`` and
the register ``o_restart`` is set for the first RESTART cycle. RESTART lasts
``RESTART_CYCLES`` = 2 cycles, and at the end of its last cycle the unit
returns to RUN, or enters DRAIN again if ``CTRL.RATE`` differs from the new
rate. ``o_rate_busy`` is high outside RUN, and ``o_tx_open`` is high in RUN.
Every output is a register or one comparison of the phase.

``nt_top`` forms the lane reset of every other unit as ``i_rst_n`` and not
``o_restart`` (``nt_cdr`` also takes the block reset, which alone clears its
phase), closes the host handshake with ``o_tx_open`` (``o_tx_ready``
and the ``i_tx_valid`` seen by ``nt_tx`` are both gated by it) and drives
zero on ``o_dac_data`` while ``o_restart`` is high. The ``i_rate`` of every
other unit is R106 while ``i_rst_n`` is low and ``o_rate`` otherwise, because
``o_rate`` still holds the old rate in the first cycle of a block reset, and
the reset values of the ``nt_adapt`` banks and of the committed VGA code of
the sequencer follow ``i_rate``. In the lane reset cycle ``o_rate`` already
holds the new rate.

Inside ``nt_regs`` the lane reset cycle acts as follows:

- ``nt_regs_bank`` loads the committed bank with ``reset_bank`` of the new
  rate, sets the preset flag and sets the index to 0, and this load wins over
  every other request on the bank;
- the restore, fallback and preset load inputs are ignored and set no
  ``INT_STATUS`` bit, because their owners are in reset;
- ``o_pready`` is low.

``nt_regs_bank`` holds a commit as it holds one behind a restore, with
``o_rate_busy`` added to the requests that hold it. Requests that arrive while
it is held merge into it, and it is applied once in the first cycle with
``o_rate_busy`` low and no restore or fallback. Preset loads index the ladder
of the rate in force, and the VGA target in force is that of preset i of the
same ladder.

The cycles of a change started by a ``CTRL`` write with its access phase in
cycle w and a ``CMD.COMMIT`` with its access phase in cycle w + 4 are listed
below.

.. table:: Rate change with a commit (CTRL.RATE access phase in cycle w)

   =====  =======  ===============  ===============  ===========  ==============  ================
   Cycle  Phase    ``o_rate_busy``  ``o_restart``    COMMIT_PEND  ``o_commit``    Committed at end
   =====  =======  ===============  ===============  ===========  ==============  ================
   w + 1  RUN      0                0                0            0               old
   w + 2  DRAIN    1                0                0            0               old
   w + 3  DRAIN    1                0                0            0               old
   w + 4  DRAIN    1                0                0            0               old
   w + 5  RESTART  1                1                0            0               new reset set
   w + 6  RESTART  1                0                1            0               new reset set
   w + 7  RUN      0                0                1            1               shadow bank
   w + 8  RUN      0                0                0            0               shadow bank
   =====  =======  ===============  ===============  ===========  ==============  ================

Slices
======

A SLICE write drives the slice index and both fields, merged by byte lane
with the live values of cycle t. The offset is written when lane 0 or 1 is
strobed and the gain when lane 2 or 3 is strobed. A field that is not written
keeps its hardware update of that cycle. Slice registers with an index of
``N_SLICE`` or above are unmapped in reduced configurations.

Register map details
====================

The unit implements the register map with the details below.

.. table:: Decided behaviour

   ====  ======================================================================
   No.   Decision
   ====  ======================================================================
   1     SLICE_CTRL has bit 0 OFFSET_FREEZE and bit 1 GAIN_FREEZE, reset 0,
         which stop the offset and gain steps of slice adaptation.
   2     ``SNR`` holds a 16-bit value in bits 15:0.
   3     Every write, including CMD bits and SLICE writes, acts at the end of
         the access phase, as in the access timing table.
   4     The committed bank is loaded when the commit is applied, together
         with the live bank. A restore that holds a commit reads the previous
         committed bank.
   5     STATUS.COMMIT_PEND is high in the cycle after a commit met a
         restore or fallback, and from the cycle after a commit met a rate
         change to the cycle in which it is applied. A read shows it when its
         setup phase is in such a cycle.
   6     INT_STATUS.ROLLBACK is set by every restore and FALLBACK by every
         fallback request.
   7     A setup phase in the last reset cycle returns the reset values.
   8     Bank fields read zero-extended. Only ``CDR_INTEG`` is sign-extended.
   9     A SLICE write with strobes on one field only leaves the other field
         and its hardware update alone.
   10    ``STATUS.CDR_LOCK`` and ``CDR_STATUS`` bit 8 show the same input, as
         do ``STATUS.CHK_LOCK`` and ``CHK_STATUS`` bit 0, and
         ``STATUS.SEQ_STATE`` and ``SEQ_STATUS.STATE``.
   11    The VGA target in force reaches ``nt_adapt`` through
         ``cfg_t``. ``ADAPT_CTRL`` reads back the value written, whatever
         target is in force.
   12    SEQ_CTRL has MAX_ROLLBACK in bits 3:0, SEARCH_EN in bit 4 and
         SEARCH_TRIES in bits 9:8, reset 0x0000_0114.
   13    The bank register DFE holds H1 in bits 9:0 and H2 in bits 25:16. A
         SHADOW write with lanes 0 and 1 strobed writes H1 and one with lanes
         2 and 3 strobed writes H2, and a field with one of its two lanes
         strobed takes the unstrobed bits from the shadow bank.
   14    The SHADOW, LIVE, COMMITTED and LASTGOOD readbacks of DFE show both
         taps of their bank, each read zero-extended, so the last-good
         snapshot readback includes h2.
   15    ADAPT_FREEZE has a write mask of 0x1FFF_FFFF, so H2 in bit 28 is
         stored and reaches ``nt_adapt`` in ``freeze_t``, and bits 31:29 read
         zero.
   16    CTRL.RATE is bit 15, STATUS.RATE bit 6 and STATUS.RATE_CHANGE bit 7.
         PROF_CDR212[p] is at 0x0A8 + 4 p with the fields and write mask
         (0x1F1F_FFFF) of PROF_CDR[p], reset 0x0008_846C for p = 0 and
         0x020A_868D for p = 1.
   ====  ======================================================================

Assertions
==========

The modules carry the concurrent assertions below, which run in Verilator with
``--assert``. They are left out where ``SYNTHESIS`` is defined.

.. table:: Concurrent assertions

   ========================  ============  ====================================================
   Assertion                 Module        Property
   ========================  ============  ====================================================
   ``a_pready_reset``        nt_regs_apb   ready low in reset
   ``a_pready_access``       nt_regs_apb   ready high in every access phase after reset but the lane reset
   ``a_pready_hold``         nt_regs_apb   ready low in the lane reset cycle
   ``a_pslverr_access``      nt_regs_apb   error only in an access phase
   ``a_prdata_access``       nt_regs_apb   read data non-zero only in a read access phase
   ``a_error_no_write``      nt_regs_apb   no write with an error response
   ``a_setup_then_access``   nt_regs_apb   requester follows a setup phase with an access
   ``a_access_stable``       nt_regs_apb   requester holds address, direction and data
   ``a_hold_one_cycle``      nt_regs_bank  no restore or fallback while a commit is held outside a change
   ``a_commit_pulse``        nt_regs_bank  host commit lasts one cycle unless a new request follows
   ``a_commit_not_busy``     nt_regs_bank  no host commit applied with a restore, fallback or change
   ``a_held_in_change``      nt_regs_bank  a commit due during a rate change is held
   ``a_commit_copy``         nt_regs_bank  committed bank equals the shadow after a host commit
   ``a_committed_hold``      nt_regs_bank  committed bank changes only on a host commit, load or rate load
   ``a_held_applied``        nt_regs_bank  outside a change a held commit is applied in the next cycle
   ``a_load_copy``           nt_regs_bank  committed bank equals the next preset after a load
   ``a_load_index``          nt_regs_bank  the index steps modulo 3 only on an applied load
   ``a_load_not_host``       nt_regs_bank  no load applied with a host commit applied or held
   ``a_load_needs_flag``     nt_regs_bank  no load applied with the flag clear
   ``a_flag_commit``         nt_regs_bank  the flag is clear after every host commit applied
   ``a_flag_hold``           nt_regs_bank  the flag changes only on a host commit applied or a rate load
   ``a_index_legal``         nt_regs_bank  the index is below 3
   ``a_rate_load``           nt_regs_bank  the rate load leaves the new reset set, the flag set and i = 0
   ``a_rate_load_alone``     nt_regs_bank  no host commit or preset load with the rate load
   ``a_preset_zero_r106``    nt_regs_bank  preset 0 of R106 equals the R106 reset set
   ``a_preset_zero_r212``    nt_regs_bank  preset 0 of R212 equals the R212 reset set
   ``a_phase_legal``         nt_regs_rate  the phase is RUN, DRAIN or RESTART
   ``a_restart_first``       nt_regs_rate  ``o_restart`` is high exactly in the first RESTART cycle
   ``a_rate_at_restart``     nt_regs_rate  the rate in force changes only in the first RESTART cycle
   ``a_rate_held``           nt_regs_rate  the rate in force holds unless RESTART begins
   ``a_tx_closed``           nt_regs_rate  the host handshake is closed throughout a change
   ``a_drain_length``        nt_regs_rate  DRAIN lasts ``TX_LATENCY`` cycles and RESTART follows
   ``a_restart_length``      nt_regs_rate  RESTART lasts ``RESTART_CYCLES`` cycles
   ``a_cmd_in_access``       nt_regs       command pulses only in a write access phase
   ``a_slice_in_access``     nt_regs       slice writes only in a write access phase
   ``a_ro_never_written``    nt_regs       no write to a read-only address
   ``a_error_no_change``     nt_regs       RW registers and shadow unchanged after an error
   ``a_set_wins``            nt_regs       a set bit is set after a clear in the same cycle
   ``a_irq_registered``      nt_regs       interrupt is the masked status one cycle later
   ``a_commit_done``         nt_regs       COMMIT_DONE set after every host commit applied
   ``a_load_no_done``        nt_regs       a load alone leaves COMMIT_DONE clear
   ``a_live_load_alone``     nt_regs       no live bank load with a restore or fallback
   ``a_target_in_force``     nt_regs       the VGA target follows the flag, the index and the rate
   ``a_restart_live_alone``  nt_regs       no live bank load in the lane reset cycle
   ========================  ============  ====================================================

The unit has no testbench of its own, because the register map is tested at
the top level.
