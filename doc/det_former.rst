Detector former
===============

``fbp_det_former`` turns each stored round from the ingress into the round's
96 detectors and their enable bits, tagged with the profile, phase,
``since_start`` and ``since_swap`` that the window manager and the engines
use. It keeps a check history of eight rounds per patch, a replica of the
detector definitions of the four profile slots, and the active profile
selection, phase and boundaries of every patch. Four detectors are formed per
cycle, so a round occupies the forming stage for 24 cycles, and successive
rounds, of one patch or of several, follow one another without a gap.

``fbp_det_former`` only connects its submodules, one for each stage of the
round pipeline, and the table replica. The tags that a round carries from
stage to stage, the decided selection and the check window are the packed
types of ``fbp_det_former_pkg``. Each submodule reports the profile slots of
the rounds it holds, and ``profile_busy_o`` is the OR of these.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``fbp_det_former_capture``
     - beat capture, header lookup and handoff (stage 1 and 2)
   * - ``fbp_det_former_select``
     - patch state, profile selection, phase and boundaries
   * - ``fbp_det_former_history``
     - check history RAM and load window (stage 3)
   * - ``fbp_det_former_terms``
     - group issue, term selection, boundary rules and detector assembly (stage 4)
   * - ``fbp_det_former_output``
     - two output slots and their credits (stage 5)
   * - ``fbp_det_former_table``
     - definition RAM, phase and slot header tables, table port

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - function
   * - ``round_valid_i``, ``round_ready_o``, ``round_beat_i``
     - in, out, in
     - ``logic``, ``logic``, ``round_beat_t``
     - stored rounds from the ingress, five beats each
   * - ``det_valid_o``, ``det_ready_i``, ``det_round_o``
     - out, in, out
     - ``logic``, ``logic``, ``det_round_t``
     - one formed round per transfer, to the window manager
   * - ``table_valid_i``, ``table_ready_o``, ``table_flit_i``
     - in, out, in
     - ``logic``, ``logic``, ``table_flit_t``
     - the former's branch of the table network
   * - ``fence_ack_o``
     - out
     - ``logic``
     - one-cycle pulse per ``TABLE_FENCE`` flit, after every earlier flit is written
   * - ``pending_valid_i``, ``pending_profile_i``, ``pending_phase_i``, ``pending_round_i``
     - in
     - per patch
     - pending profile selection from the store: slot, starting phase, effective round
   * - ``select_taken_o``
     - out
     - per patch
     - one-cycle pulse when the pending selection is applied
   * - ``flush_i``
     - in
     - per patch
     - one-cycle flush pulse from the register unit
   * - ``active_valid_o``, ``active_profile_o``, ``active_phase_o``, ``boundary_round_o``
     - out
     - per patch
     - active selection, phase of the last formed round and swap boundary, for ``P_ACTIVE``
   * - ``profile_busy_o``
     - out
     - one bit per slot
     - a round inside the former was or will be formed from the slot

The type parameters ``round_beat_t``, ``det_round_t`` and ``table_flit_t``
default to ``fbp_round_beat_t``, ``fbp_det_round_t`` and ``fbp_table_flit_t``.
Per-patch ports are packed arrays of ``CFG.patches`` entries.

Round pipeline
--------------

A round passes through five stages, and each stage holds at most one round.

#. Capture. The five beats are written into a 288-bit capture register. The
   cycle after the first beat, the round's profile, phase and boundaries are
   decided and the patch state is updated. A cycle later the phase's check
   and detector counts are looked up.
#. Handoff. When the round is complete and the load stage is free, the
   outcomes, with every check at or beyond the phase's check count cleared,
   are written into the history row of the patch and round (row
   ``8 patch + round mod 8``) and into row 0 of the load window.
#. History load. Rows 1 to 6 of the load window are read from the history
   RAM, one per cycle, for the rounds one to six back. A row whose round lies
   before the start boundary (offset above ``since_start``) is not read and
   stays zero.
#. Forming. The load window is copied into the forming window and the 24
   definition rows of the round's profile and phase are read, one per cycle.
   Each row holds the 48 terms of four detectors. A row is read in the cycle
   before its group issues and is registered, so the first row is read in the
   cycle before the round starts and the start condition is registered from
   its next state. In the cycle after the issue every term selects the outcome
   of its check in each of the seven window rows, and the boundary rules
   decide whether it is used, dropped or disables its detector. In the cycle
   after that the row of the term's offset gives its outcome, and the four
   parities and enables are merged into the round being assembled.
#. Output. The assembled round enters a two-slot output buffer. A round
   starts forming only when a slot is reserved for it, so backpressure on
   ``det_ready_i`` stops forming between rounds and never inside one.

With the window manager ready, the former forms one round every 24 cycles,
and a round leaves about 35 cycles after its last beat when the former was
idle. Eight aligned rounds drain in about 210 cycles. ``round_ready_o`` falls
only while a complete round waits for the load stage.

The history and definition RAMs sit behind the project's wrappers.

.. list-table::
   :header-rows: 1

   * - storage
     - size
     - kind
   * - check history
     - ``8 CFG.patches`` rows of 288 bits
     - ``fbp_ram_1r1w``
   * - detector definitions
     - 12 banks of 576 rows of 64 bits (4 slots, 6 phases, 24 groups)
     - ``fbp_ram_1rw``
   * - load and forming windows, capture register
     - 2 x 7 x 288 and 288 bits
     - flops
   * - phase and slot headers
     - 24 x (9 + 7) and 4 x 4 bits
     - flops, cleared by reset

Bank ``3 j + w`` holds word ``w`` of detector ``4 g + j`` at row
``24 (6 slot + phase) + g``, so one read returns the four detectors of group
``g``. The table word index is divided by three with a constant multiply
(``(index * 171) >> 9``, exact below 512).

Profile selection and phase
---------------------------

Each patch holds whether an experiment is running, the active slot and its
starting phase, the phase of the last round, the start boundary and the swap
boundary. For every round, in the cycle after its first beat:

* A round with ``start``, or the first round after reset or a flush, begins
  an experiment. Its round becomes both boundaries. It takes the pending
  selection if one is valid. Otherwise it keeps the active slot and starts at
  that selection's starting phase.
* Any other round takes a valid pending selection when
  ``round - effective`` (modulo 2^16) is below 2^15. The round becomes the
  swap boundary and gets the selection's starting phase.
* Otherwise the phase advances by one and wraps to 0 at the slot's phase
  count from the slot header.

``select_taken_o`` pulses in the following cycle. A round for a patch without
any selection is formed with every detector at value 0 and enable 0.

The register unit refuses a starting phase at or past the slot's phase count,
and activation refuses a count above 6, so the phase of a selected round is
always below 6 and the header tables are read in range
(``lookup_phase_in_range_a``). A phase of 6 or 7 would read zero counts. In
the same way a term whose check is 288 or more reads outcome 0, and
``term_check_in_round_a`` flags such a term in a detector that the phase uses,
because an image must keep to the check limit.
``since_start`` and ``since_swap`` are ``min(round - boundary, 7)`` modulo
2^16. A term with offset ``k`` lies before a boundary when ``k`` exceeds the
tag, which is the rule of the decoding algorithm. A swap rule of 3 acts as
disable.

Table port
----------

The replica takes ``TABLE_SLOT_HEADER`` (phase count), ``TABLE_PHASE_HEADER``
(check and detector counts, clamped to 288 and 96) and ``TABLE_DETECTORS``
flits and ignores every other kind, as well as detector words with an index
of 288 or more and headers with a phase above 5. A flit passes an input
register and a write register. A detector word is written in a cycle in which
forming does not read the definition RAM and otherwise waits in the write
register, which holds ``table_ready_o`` low once the input register is full
too. Forming is never delayed by table traffic, so a long run of rounds
starves the table port until the run ends. A fence is acknowledged when it
leaves the write register, after every earlier word was written.

Writing the tables of a slot that a round inside the former uses would change
that round. The store must count ``profile_busy_o`` in its slot-in-use test,
together with the active and pending selections.

Flush and reset
---------------

``flush_i`` clears the patch's experiment, active selection, phase and
boundaries, and removes every round of the patch inside the former. A round
whose first beat is taken in the flush cycle or earlier is never delivered,
and a round held in the output buffer is withdrawn even while
``det_valid_o`` is high, so a flush is the one case in which valid falls
without a transfer. The rest of an interrupted round's beats are taken and
dropped. Stale history rows are left in place, because the start boundary
keeps them from being read.

Reset clears the patch state, the pipeline and the header tables. The
definition RAM keeps its contents, and the store reloads every slot after
reset. ``round_ready_o`` is high in the first cycle after reset.

Verification
------------

The unit test ``dv/unit/det_former`` checks every formed round against a
model of the detector rules, the profile selection and the phase sequence
written in the testbench. Profiles are loaded through the table port with
random gaps, in random word order and mixed with ignored table kinds. Inputs
change at the falling clock edge.

Assertions at the check history's ports require every row written or read to
lie in the region of the round's own patch, judged from the row number
(``history_write_own_patch_a``, ``history_own_patch_a``).

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``random``
     - 600 rounds on eight patches with random terms and outcomes, swaps, ends, restarts, random flushes, beat gaps and 60 % ``det_ready_i``
   * - ``r10_start_boundary``
     - terms of offset 0 to 6 with both start rules over the first eight rounds, after an experiment of all-ones outcomes, directly behind it, after a flush and with a new selection
   * - ``swap_rules``
     - a swap at an effective round with keep, drop and disable terms that read pre-swap rounds of a profile with fewer checks
   * - ``phase_wrap``
     - phase counts 1 to 6 from random starting phases
   * - ``flush_mid_traffic``
     - a flush during the beats, during forming and while the round is held at the output
   * - ``table_while_forming``
     - a slot loaded while 64 rounds are formed back to back, then used
   * - ``throughput``
     - 128 rounds back to back, then eight patches at one round per 600 cycles, aligned and staggered
   * - ``reset_mid_round``
     - reset in the middle of a round, then a first beat in the first cycle out of reset

The measured rate is 24.0 cycles per round back to back. An aligned wave of
eight rounds drains in about 210 cycles, and staggered rounds never see
``round_ready_o`` low. ``+test=NAME`` runs one test.
