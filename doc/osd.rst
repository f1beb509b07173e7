Ordered-statistics pass
=======================

``fbp_osd`` finishes a job that BP leaves unconverged with the OSD-0 pass of
the decoding algorithm (Ordered-statistics pass). It sits in every engine
instance beside the datapath, because the posteriors it ranks never leave the
banks, and its time is engine time that the scheduler reserves, charges and
revokes with the extra iterations. The unit ranks the window's candidates by
reading the banks a bank row at a time, writes each candidate's rank back into
its posterior register, gathers the rows of the elimination from one more
pass of the window's beats, eliminates one candidate column a cycle, and
writes the decision of every mechanism beside the BP decision bits.

In this release ``fbp_osd`` is built and tested alone. The engine does not
yet instantiate it, the scheduler drives ``osd`` low on every start, and the
result header's pass bits are always 0.

Steps and cycles
----------------

.. list-table::
   :header-rows: 1

   * - step
     - work
     - cycles at most
   * - ranking
     - a count pass that reads one of the ``E(W)`` bank rows every ``OSD_COUNT_SPLIT`` (2) cycles and counts the candidates below each value, then a rank pass that reads one row every ``OSD_RANK_SPLIT`` (4) cycles, ranks it and writes its ranks back
     - ``6 E(W) + 16``
   * - gathering
     - one pass of the window's beats through the walker and the read crossbar, in which a lane receives its mechanism's rank and kept flag instead of its posterior
     - ``L(W) + 73``
   * - elimination
     - one candidate column a cycle, at most ``M`` columns and one step that finds the stop
     - ``M + 4``
   * - decision
     - one read of each bank row's ranks a cycle and the write of its decision bits
     - ``E(W) + 6``

``E(W)`` is ``bank_entries(W, 160)``, the bank rows that hold a window of W
slots (15 at ``W = 8``), and ``L(W)`` is ``iteration_slots(W)``. The figures
hold for a bank read latency of at most ``OSD_READ_LATENCY`` (2) cycles. The
gathering's figure holds when the first beat is offered at most ``D`` (17)
cycles after ``gather_start_o`` and every later beat as soon as the unit is
ready for it. It covers the ``L(W)`` beats, 8 cycles of the unit's own
pipeline and at most ``R / OSD_WRITE_SLOTS`` (48) cycles in which the unit
holds a beat while it writes that beat's rows. The ranking counts from the cycle of ``start_i``
to that of ``gather_start_o``, and the whole pass ends in the cycle of
``done_o``. The sum is ``T_OSD(W)``, the package function ``osd_time``, which
the scheduler charges:

.. list-table::
   :header-rows: 1

   * - W
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``T_OSD(W)``
     - 272
     - 290
     - 311
     - 332
     - 346
     - 367
     - 388

Ports
-----

The parameters are ``CFG``, ``BANK_COUNT`` (160 in every build that decodes
the shipped profiles), ``LANE_COUNT`` (128, ``LANES``), ``CANDIDATES`` (``M``,
default ``OSD_CANDIDATES``) and ``ROWS`` (``R``, default ``OSD_ROWS``). Only
the reduced builds for layout and proofs change the last four. ``PW`` is the
posterior width, ``CFG.msg_width + 2``, and ``ENTRY_W`` is
``$clog2(bank_entries(8, BANK_COUNT))``, the package's ``ENTRY_W`` at 160
banks. The widths below are given for the default sizes; lane ports have
``LANE_COUNT`` entries and bank ports ``BANK_COUNT``. Rank ports keep
``OSD_RANK_W`` bits at every size. Every input is sampled at the rising edge
of ``clk_i``.

.. list-table::
   :header-rows: 1

   * - port
     - direction, width
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and asynchronous active-low reset
   * - ``start_i``
     - in, 1
     - one-cycle pulse that starts a pass on the window now held in the banks, ignored while ``busy_o`` is high
   * - ``revoke_i``
     - in, 1
     - one-cycle pulse that ends the pass at once, without a decision
   * - ``window_rounds_i``
     - in, ``window_t``
     - W, stable from ``start_i`` to the end of the pass
   * - ``slot_mechs_i``
     - in, 8 x 16
     - mechanism count of each window slot's phase, stable like W
   * - ``busy_o``
     - out, 1
     - high from the cycle after ``start_i`` up to and including the cycle of ``done_o``, and low from the cycle after a ``revoke_i``
   * - ``row_read_o``, ``row_entry_o``
     - out, 1 and ``ENTRY_W``
     - read of bank row ``row_entry_o`` in every bank
   * - ``row_valid_i``, ``row_value_i``, ``row_keep_i``
     - in, 1, 160 x ``PW`` and 160
     - the row read, in the order of the reads, a fixed number of cycles later (``OSD_READ_LATENCY`` or fewer for the charge); ``row_value_i`` is the posterior, or the rank in its low ``OSD_RANK_W`` bits once the row's rank is written, and ``row_keep_i`` the kept flag
   * - ``rank_write_o``, ``rank_entry_o``, ``rank_o``, ``rank_keep_o``
     - out, 1, ``ENTRY_W``, 160 x ``OSD_RANK_W`` and 160
     - rank and kept flag of every entry of a bank row, written over its posterior; an entry that is not kept, candidate or not, gets rank 0 and kept flag 0
   * - ``gather_start_o``
     - out, 1
     - one-cycle pulse that asks for the gathering pass of the window's beats
   * - ``gather_valid_i``, ``gather_last_i``, ``gather_continued_i``
     - in, 1 each
     - a beat of the gathering pass, the window's last beat, and a beat whose last check goes on in the next beat
   * - ``gather_ready_o``
     - out, 1
     - the unit takes the beat on the lane inputs in a cycle with ``gather_valid_i`` and ``gather_ready_o`` both high, and the source holds it until then
   * - ``lane_valid_i``, ``lane_first_i``, ``lane_active_i``, ``lane_history_i``
     - in, 128 each
     - the lane carries an edge, starts a check, is active, is a history edge; a valid lane that is neither active nor history is masked
   * - ``lane_syndrome_i``, ``lane_enable_i``
     - in, 128 each
     - syndrome and enable bit of the check, at the check's first lane
   * - ``lane_rank_i``, ``lane_keep_i``
     - in, 128 x ``OSD_RANK_W`` and 128
     - rank and kept flag of an active lane's mechanism
   * - ``lane_decision_i``
     - in, 128
     - committed decision of a history lane's mechanism
   * - ``decision_write_o``, ``decision_entry_o``, ``decision_o``
     - out, 1, ``ENTRY_W`` and 160
     - the pass's decision of every entry of a bank row, written only by a pass that ends with ``OSD_FOUND``
   * - ``done_o``, ``outcome_o``
     - out, 1 and ``fbp_osd_outcome_e``
     - one-cycle pulse at the end of a pass that was not revoked, after its last decision write; ``outcome_o`` is held from ``done_o`` to the next ``done_o``
   * - ``rows_o``, ``kept_o``
     - out, ``OSD_ROW_W`` and 8
     - rows gathered (saturating at ``R + 1``) and candidates kept, held from ``done_o`` to the next start

Lanes and beats follow the datapath's conventions (engine chapter, Pipeline
and Split checks). Beats arrive in window order, at most one a cycle, and a
continued beat is followed by its joined beat as the next beat taken. Lane 0
of a joined beat continues the open check and is not a first lane. A check
ends at the lane before the next first lane or invalid lane, or at lane 127
when the beat is not continued.

Bank rows
---------

Entry ``e`` of bank ``b`` holds the mechanism with linear index
``g = 160 e + b``, slot ``t = g div 289`` and index ``m = g mod 289``, so a
bank row holds 160 consecutive linear indices and bank order within a row is
window-index order. The unit takes the slot and index of every bank and row
from constant tables selected by the row, never by a divide, and marks the
entry as a candidate when ``t < W`` and ``m`` is below slot ``t``'s mechanism
count. A row is read once in each ranking pass and once for the decision. A bank that receives a rank write replaces its
posterior with the rank and keeps the kept flag beside it. The posteriors are
not needed after the ranking, because the BP decision bits are kept apart and
a revoked or failed pass reports them.

Rows and elimination
--------------------

The gathering forms a row at the first lane of every enabled check whose
active edges reach a kept candidate, with the check's syndrome folded with the
committed decisions of its history edges. The open check of a continued beat
is carried into the joined beat and formed there, so a split check gives one
row. Rows take their indices in the order of their first lanes, from 0 up.

The unit writes at most ``OSD_WRITE_SLOTS`` (8) rows a cycle into the
elimination array, one on each write slot. Write slot ``s`` carries only rows
whose index is ``s mod OSD_WRITE_SLOTS``, so array row ``r`` is written only
from slot ``r mod OSD_WRITE_SLOTS``. A row on another slot would be lost,
because the array's write decode of each row looks at that one slot. The rows
of a beat are written over ``ceil(b / 8)`` cycles for ``b`` rows, and the unit
holds the next beat (``gather_ready_o`` low) until the last of them. Rows
beyond ``R`` are counted but not written.

The array holds ``R`` rows of ``M + 1`` bits in flops, the syndrome bit being
the last, and its clock is gated off outside the gathering and the
elimination. The elimination takes one column a cycle in rank order. The
pivot of a column is the unpivoted row of lowest index with the column's bit
set, and it is added to every other row with that bit set in the next cycle,
while the pivot of the following column is chosen from both outcomes of that
addition. The elimination stops at the first column at which every unpivoted
row has syndrome 0, or after column ``M - 1``.

The gathering always runs to the window's last beat, and ``rows_o`` counts
every row it gives. The elimination runs only when the gathering ends without
``OSD_UNREACHED`` or ``OSD_ROWS_OVER``, and the decision is written only for
``OSD_FOUND``. Any other outcome raises ``done_o`` without a decision write.
A check that reaches kept candidates only through edges whose bits cancel
gives an all-zero row, and with syndrome 1 it leaves that row unpivoted
(``OSD_UNSPANNED``). An enabled check with folded syndrome 1 whose active
edges reach no kept candidate is ``OSD_UNREACHED``, whether it has active
edges to candidates that were not kept or none at all.

Decision
--------

The decision bits written by ``decision_write_o`` are a store of their own in
each bank entry. The unload takes its source from them instead of the BP
decision bits when the control sets the job's pass flag on ``done_o`` with
``OSD_FOUND``. A revoke that reaches the control in the cycle of ``done_o``
wins: the job ends as revoked with the BP decision.

A start can follow a revoke in the next cycle. The unit counts the bank rows
it has read and not yet received, and drops as many returning rows after a
revoke, so a row read for the revoked pass is never taken as a row of the new
one.
