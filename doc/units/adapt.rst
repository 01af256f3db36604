.. ============================================================================
.. adapt.rst : adaptation unit nt_adapt
.. ============================================================================

================
Adaptation Unit
================

.. sectnum::

Design
======

``nt_adapt`` owns the live, candidate and last-good coefficient banks of the
lane. The live bank is the set in force. Its coefficient set drives the
``i_live_coef`` input of ``nt_rxfe``, and its VGA and CTLE codes drive
``o_vga_code`` and ``o_ctle_code`` at the top level. The bank rules are those
of the Nitre-DSP Lane Interface Specification, sections Banks and Requests
that meet.

The unit is built around a bank core that takes four kinds of request: a host
commit from ``nt_regs``, the snapshot commands of ``nt_seq``, and coefficient
steps from the update engine. Every bank is a register that is loaded whole
in one cycle, so a word always sees one complete set. A valid flag marks the
candidate that may still be promoted.

Ports
=====

The ports of ``nt_adapt`` are listed below.

.. table:: nt_adapt ports

   ==================  ===  ===============  ====================================================
   Name                Dir  Type             Function
   ==================  ===  ===============  ====================================================
   ``i_clk``           in   logic            DSP clock
   ``i_rst_n``         in   logic            synchronous reset, active low
   ``i_commit``        in   logic            host commit, one cycle
   ``i_commit_bank``   in   ``bank_t``       committed bank at the end of the cycle
   ``i_snap``          in   ``snap_cmd_t``   capture, promote, restore and fallback
   ``i_freeze``        in   ``freeze_t``     fields of ``ADAPT_FREEZE``
   ``i_step_valid``    in   logic            engine step request
   ``i_step_up``       in   ``coef_mask_t``  coefficients to raise by one LSB
   ``i_step_down``     in   ``coef_mask_t``  coefficients to lower by one LSB
   ``o_step_taken``    out  logic            the step of this cycle is applied
   ``o_live``          out  ``bank_t``       live bank
   ``o_candidate``     out  ``bank_t``       candidate bank
   ``o_lastgood``      out  ``bank_t``       last-good bank
   ==================  ===  ===============  ====================================================

``coef_mask_t`` has one bit for each FFE tap, h1, a, each level and the VGA
code. Every bank and the candidate flag reset to the reset set of the
specification, and the candidate flag to zero.

Requests
========

Every request acts at the end of its cycle. The live bank takes exactly one
source, chosen in the order below.

.. table:: Live bank sources, highest priority first

   ============  ============================================================
   Request       Live bank at the end of the cycle
   ============  ============================================================
   fallback      ``i_commit_bank``
   restore       restore merge of ``i_commit_bank`` and last-good
   commit        ``i_commit_bank``
   step          live bank stepped by the masks
   none          unchanged
   ============  ============================================================

``nt_regs`` holds a commit that meets a restore or fallback, so ``i_commit``
is never high together with either, and an assertion checks this. A step in a
cycle with a commit, restore or fallback is dropped, and ``o_step_taken`` is
low in that cycle.

The candidate and last-good banks are updated as follows.

.. table:: Candidate and last-good updates

   =================================  ======================================================
   Request                            Effect
   =================================  ======================================================
   capture                            candidate takes the live bank of the cycle, flag set
   promote with the flag set          last-good takes the candidate of the cycle
   promote with the flag clear        no effect
   commit                             last-good takes ``i_commit_bank``, flag cleared
   =================================  ======================================================

A commit wins over a capture or promote in the same cycle. The candidate that a
capture in that cycle loads is therefore never promoted, because it holds the
set from before the commit. A promote and a capture in one cycle move the old
candidate to last-good and load the new one. Restore and fallback leave the
candidate and last-good banks alone. Because every commit also loads last-good
and the banks reset together, the last-good bank equals the committed bank
until the first promotion after a reset or a commit.

Restore merge
=============

A restore takes the fields below from ``i_commit_bank`` and every other field
from the last-good bank.

.. table:: Fields taken from the committed bank on a restore

   ===========================  ==================================================
   Field                        Condition
   ===========================  ==================================================
   mode, main position m        always
   FFE tap k                    ``ADAPT_FREEZE.TAP[k]`` set, or k = m - 1
   h1                           ``ADAPT_FREEZE.H1`` set
   a                            ``ADAPT_FREEZE.A`` set
   the four levels              ``ADAPT_FREEZE.LEVELS`` set
   VGA code                     ``ADAPT_FREEZE.VGA`` set
   CTLE code                    always
   ===========================  ==================================================

Here m is the main position of the committed bank. With m = 0 there is no
first pre-cursor tap, and every tap follows its freeze bit. The CTLE code is
set only by the host, so it is taken from the committed bank like the other
fields that never adapt. The freeze mask is the one in force in the cycle of
the restore.

Engine step
===========

The update engine drives ``i_step_valid`` with one mask of coefficients to
raise and one to lower, and the core applies the steps to the live bank as it
stands in that cycle. An engine that read the bank before a commit or restore
therefore never writes a stale value back. A coefficient moves by one LSB and
stops at the end of its range, which is the full range of its format:
-512 to 511 for the taps, h1 and the levels, 0 to 255 for a and 0 to 63 for the
VGA code. Frozen coefficients are not stepped. The engine must never raise and
lower one coefficient in the same request. The main-cursor hold and the rule
for c(m-1) while the CDR loop is closed belong to the engine.

Assertions
==========

The module carries the concurrent assertions below, which run in Verilator
with ``--assert``. They are left out where ``SYNTHESIS`` is defined.

.. table:: Concurrent assertions

   ==========================  ============================================================
   Assertion                   Property
   ==========================  ============================================================
   ``a_commit_alone``          no commit together with a restore or fallback
   ``a_step_exclusive``        no coefficient raised and lowered in one request
   ``a_step_dropped``          no step taken in a cycle with a bank request
   ``a_step_bounded``          a taken step moves every coefficient by at most one
   ``a_live_hold``             live bank unchanged without a request
   ``a_commit_load``           live and last-good equal the committed bank after a commit
   ``a_fallback_load``         live equals the committed bank after a fallback
   ``a_restore_config``        mode and m come from the committed bank on a restore
   ``a_lastgood_hold``         last-good changes only on a commit or a valid promotion
   ``a_lastgood_committed``    last-good equals the committed bank before a promotion
   ==========================  ============================================================

The unit has no testbench of its own. Its banks are tested at the top level
through the register map and the sequencer.
