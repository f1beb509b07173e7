Engine
======

An engine decodes one job at a time. ``fbp_engine`` joins three units: the
graph walker (``fbp_graph_walker``) holds the engine's replica of the profile
tables and issues one beat per cycle, the check-node datapath
(``fbp_bp_engine``) holds the posteriors and messages and applies the
min-sum update of every beat, and the convergence control (``fbp_conv_ctrl``)
receives the job packet, counts iterations, tests convergence, ends the job
and sends the result packet. The datapath is split into the posterior bank
(``fbp_bp_bank``, 128 instances) and the segmented min1/min2 tree
(``fbp_bp_check_tree``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and asynchronous active-low reset
   * - ``job_valid_i``, ``job_ready_o``, ``job_flit_i``
     - in, out, in
     - ``job_flit_t``
     - job packets of this engine
   * - ``table_valid_i``, ``table_ready_o``, ``table_flit_i``
     - in, out, in
     - ``table_flit_t``
     - table writes to the replica
   * - ``fence_ack_o``
     - out
     - logic
     - one-cycle pulse once a fence and every earlier table flit are written
   * - ``sched_i``
     - in
     - ``fbp_sched_to_engine_t``
     - ``start`` with ``guaranteed`` and ``extra``, ``grant_extra`` and ``revoke`` pulses, each with ``tag``
   * - ``sched_o``
     - out
     - ``fbp_engine_to_sched_t``
     - ``idle``, ``stored``, ``ending``, ``iteration_done``, ``iterations`` and ``patch``, registered
   * - ``result_valid_o``, ``result_ready_i``, ``result_flit_o``
     - out, in, out
     - ``result_flit_t``
     - result packet with ``source`` equal to ``ENGINE_ID``

The parameters are ``CFG``, ``ENGINE_ID`` and the flit types ``job_flit_t``,
``table_flit_t`` and ``result_flit_t``, which default to the package types.

Table replica
-------------

The walker keeps the slot headers and the phase headers (mechanism and beat
counts) in flops. Beats and priors are held in RAMs behind ``fbp_ram_1r1w``.
Because the RAMs have no write mask, the beats are stored in 64 RAMs of two
lanes each (256 words of 44 bits, addressed by profile, phase and beat) and
the priors in 24 RAMs of one image word each (32 words of 60 bits, addressed
by profile and phase). A lane is stored in 22 bits without its reserved bits.
Table writes use the write ports only and the walker and the initialisation
use the read ports only, so a table write never waits for the decoder and
``table_ready_o`` is high in every cycle after reset. The engine takes the
slot header, phase header, beat and prior kinds and ignores the others. A
fence is acknowledged in the cycle after it is accepted.

Job reception and initialisation
--------------------------------

The packet is stored flit by flit: header, tags, ``N`` syndrome flits, ``N``
enable flits and 14 history flits, with ``N`` taken from the header's W. The
cycle after the tags arrive, the walker latches the beat and mechanism counts
and ``alpha`` of every slot, a cycle later the first and last beat of every
slot and the window's beat count, and a cycle after that the iteration length.
The posteriors are initialised one window slot per cycle from
that slot's 288 priors (one read of the prior RAMs), for the ``W`` slots of
the build's longest window (``CFG.window_rounds``). Each bank entry has a
fixed slot and mechanism, so initialisation needs no crossbar. The control
addresses the prior reads from a slot register of its own, apart from the
count that ends the initialisation. The datapath decodes the slot and the mechanisms below
its count from the prior read request, a cycle before the priors arrive. It
registers the priors as they enter, masked with the mechanisms, and the banks
select the slot a cycle later with registered one-hot vectors. A bank writes
a slot's posteriors two cycles after the slot's ``init`` pulse, so the
initialisation ends ``W + 4`` cycles after the cycle that accepts the tags.
Decoding starts when the packet is complete, the initialisation is done and
the previous result has left the engine. The control stores the tags,
syndrome and enable bits of ``W`` slots, and its ports to the walker carry
eight slots, the rest of them zero. ``job_ready_o`` is high while no packet
is stored or decoded, which includes the unload of the previous job.

Pipeline
--------

The walker runs a slot counter from 0 to ``L - 1`` with ``L = max(B_total,
16)``. Position ``j`` below ``B_total`` issues beat ``j`` of the window, whose
slot is the number of slots that end at or before ``j``. The slot and beat RAM
address of a position are formed in the cycle before the counter reaches it,
for both positions it can take next (0 and one step on), and registered, so
the beat RAMs are addressed from flops. In the cycle after the read the
beat RAM returns 128 lanes and every lane gets its class, its linear index
``g = 288 t + mech`` with ``t = (s - back) mod 8``, its bank ``g mod 128`` and
entry ``g div 128``, and, for the first lane of a check, the syndrome and
enable bits of its detector. A history edge (``s < back``) gets the same bank
as an active edge would and an entry in the history bits, which are stored as
if they were window slots 2 to 7 of a window eight slots earlier, so that
history bit ``288 h + m`` sits at ``g = 576 + 288 h + m``.

The cycles of a beat, counted from the posterior read ``R``:

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - ``R - 4``
     - slot and beat RAM address of the next position
   * - ``R - 3``
     - slot counter, beat RAM read
   * - ``R - 2``
     - lane classes, banks and entries, syndrome lookup
   * - ``R - 1``
     - bank addresses from the lanes (one-hot select per bank)
   * - ``R``
     - posterior and history read in every bank
   * - ``R + 1``
     - read crossbar, message row read
   * - ``R + 2``
     - ``V = sat_M(P - C_old)``, sign, magnitude and parity inputs
   * - ``R + 3``
     - segmented prefix and suffix scans, steps of 1 and 2 lanes
   * - ``R + 4``
     - scan steps of 4 and 8 lanes
   * - ``R + 5``
     - min1, min2, index and parities of each check at every lane
   * - ``R + 6``
     - ``floor(alpha min / 16)``, new message, delta, unsatisfied checks
   * - ``R + 7``
     - message row write, write crossbar
   * - ``R + 8`` to ``R + 14``
     - delay registers, the last of which is the bank's decoded write entry
   * - ``R + 15``
     - ``P = sat_Q(P + delta)`` in the bank, sign change detection

A beat's update lands 15 cycles after its read, so a beat issued at slot
``n`` sees the updates of every beat up to ``n - 16`` and no later, which is
the slot rule with ``D = 16``. Invalid lanes and the first lane of a check
bound the segments of the scans, and a masked or history lane enters the tree
with the magnitude ``M + 1`` so that it never becomes ``min1``. Messages of
the first iteration of a leg are read as zero, so the message RAM is never
cleared.

Convergence and the end of a job
--------------------------------

Each slot carries its iteration's parity and an iteration-start mark through
the pipeline. Two sign-change flags, one per parity, restart when the first
beat of an iteration is read and collect every sign change of a bank update
from that cycle on. The datapath registers the OR of the banks' sign changes
before it leaves, and sends the read mark and its parity from stage ``R + 1``
to match, so the flags see every change a cycle late. The completion test
adds the registered change to the flag, so it covers every update from the
first read of iteration ``i`` up to the cycle before completion. Two
unsatisfied flags, one per parity, collect the enabled checks whose posterior
signs do not match the folded syndrome. When the start mark of
iteration ``i + 1`` reaches the update stage, every update of iteration ``i``
has landed and none of ``i + 1``. In that cycle iteration ``i`` completes, every
bank copies its signs into its decision bits, and the job ends when iteration
``i`` converged, its budget is reached, or a revoke is pending. The walker runs
ahead into iteration ``i + 1``, and that work is squashed when the job ends.
A revoke ends the job at once when at least ``guaranteed`` iterations have
completed, and otherwise when iteration ``guaranteed`` completes, so guaranteed
iterations are never revoked. The squash clears every beat in flight, and the
decision bits still hold the last completed iteration, so the result of a
revoked job carries that iteration's decision, the number of iterations
completed, ``converged`` clear and ``revoked`` set. The budget is ``guaranteed``
plus ``extra`` from the start sideband plus one per ``grant_extra`` pulse,
saturating at 63. An extra iteration counts only when it is granted before
the previous iteration completes, because the walker has already issued part
of it.

Iteration budgets
~~~~~~~~~~~~~~~~~

The control holds two budgets, each of ``guaranteed``, the extras, a pending
revoke and the ``tag`` of the start that wrote it. The stored budget belongs
to the job whose ``start`` has arrived and which has not begun decoding, and
the decoding budget to the job that decodes or was the last to decode. A
``start`` writes the stored budget and clears its revoke. In the cycle the job
begins decoding, the stored budget is copied to the decoding budget together
with any pulse of that cycle, and the stored budget is released.

``sched_o.stored`` rises in the cycle after a ``start`` and falls in the cycle
after its job begins decoding. The scheduler must not send ``start`` while
``stored`` is set, and every ``start`` must carry the complement of the
previous start's ``tag``, so the two jobs in an engine never share a tag. A
``grant_extra`` or ``revoke`` carries the tag of the job it is meant for and is
applied as follows:

.. list-table::
   :header-rows: 1

   * - condition
     - pulse applied to
   * - a job is decoding and has not stopped, and its tag matches
     - the decoding budget
   * - otherwise, a budget is stored and its tag matches
     - the stored budget
   * - otherwise
     - none, the pulse is dropped

A pulse for a job that has already stopped therefore reaches neither the job
stored behind it nor a later job. A pulse in the cycle of a ``start`` with the
new tag counts for the new job.

The control asserts that no ``start`` arrives while a budget is stored, that
the tag of a ``start`` differs from that of a job still decoding, that a stored
budget changes only by its own pulses until its job begins decoding, and that
every job begins decoding with a stored budget.

Restart legs
~~~~~~~~~~~~

Restart legs follow the slot header of window slot 0. After the last
iteration of a leg the walker issues one empty slot that carries the start
mark, and stops. When that mark completes the iteration and the job goes on,
every posterior is replaced by ``sat_Q(prior + floor(gamma (P - prior) / 16))``
in its bank, one window slot per cycle, and the walker restarts its slot
count with messages read as zero. A switch takes ``W + 22`` cycles from the
last slot of a leg to the first slot of the next (30 cycles at ``W = 8``).
The leg-end mark leaves the datapath a stage before the update stage and is
registered in the control, where it meets the start mark.

A window slot covers at most three consecutive entries of a bank, so a bank
has three blend units and entry ``e`` is blended by unit ``e mod 3``. In the
cycle after the slot's ``init`` pulse a unit selects its entry and registers
``P - prior`` and the prior. The product, shift and saturation follow in the
next cycle, which writes the entry.

Result packet
-------------

The result header is latched when the job ends, so the next packet can be
stored during the unload. The unload sends the header and then
``ceil(288 n / 128)`` rows, where row ``k`` is entry ``k`` of the decision
bits of all banks, with bits at or beyond ``288 n`` cleared. Decisions of
mechanisms beyond a phase's count are zero because their posteriors start and
stay at zero. The output register holds the flit until ``result_ready_i``.

Cycle counts
------------

An iteration takes ``L`` cycles and iterations follow one another without a
gap, so 12 iterations take 672 cycles at 56 beats and 768 cycles at 64 beats.
Measured from the first flit of a 28-flit job packet to the last flit of the
result, a job of 12 iterations takes 731 to 740 cycles at 56 beats and 827 to
836 cycles at 64 beats, with a result port that is always ready. The rest is
the packet (28 cycles), the start of decoding, the drain of the pipeline
(19 cycles after the last slot) and the unload of 19 flits.
``sched_o.ending`` is high from the cycle after the job ends until its last
result flit has left, and the next packet can be received in that time. A job
that ends as an iteration completes, which includes a revoke held for the
guaranteed iterations, raises ``ending`` in the cycle of that iteration's
``iteration_done`` pulse.
A revoke pulse that reaches a decoding job past its guaranteed iterations ends
it in the cycle after the pulse, and with a ready result port the last result
flit is offered ``2 + result_flits(C)`` cycles after the pulse (21 cycles at
``C = 8``), which ``make test-engine`` checks.

Timing
------

The walker and one posterior bank are timed alone with
``make synth-unit SYNTH_TOP=fbp_graph_walker`` and
``make synth-unit SYNTH_TOP=fbp_bp_bank``, at the ASAP7 slow corner against
``syn/fbp_top.sdc`` (1,667 ps). The beat tables are macros with their own pin
timing. The figures are the worst slack of each stage on the netlist as
written, before the buffering that layout adds. Each unit's ports carry the
SDC's 400 ps input delay, where inside the engine they are driven by
registers.

.. list-table::
   :header-rows: 1

   * - endpoint
     - stage
     - slack (ps)
   * - walker ``read_slot_q``, ``read_in_window_q``
     - slot of the next position (``R - 4``)
     - 391, 532
   * - walker ``position_q``
     - slot counter (``R - 4``)
     - 728
   * - walker ``issue_q``
     - beat RAM read (``R - 3``)
     - 977
   * - walker ``lane_*``
     - lane classes, banks and entries (``R - 2``)
     - 128
   * - walker ``slot_end_q``, ``slot_start_q``
     - slot bounds after a load
     - 75, 266
   * - walker ``iteration_last_q``
     - iteration length after a load
     - 1,153
   * - bank ``write_select_q``
     - decoded write entry (``R + 14``)
     - 1,034
   * - bank ``post_q``
     - update (``R + 15``) and restart blend
     - 23
   * - bank blend unit registers
     - restart blend, first cycle
     - 555

The registers ``read_addr_q`` drive the address pins of all 64 beat RAMs and
show -4,379 ps as written, which is the unbuffered fanout of 128 macro pins
behind one inverter. The synthesis estimate, which counts the buffers, meets
the clock for the walker (2 ps to spare, on a path from a table port into the
prior tables) and for the bank (88 ps). The walker's prior RAM reads miss by
39 ps from the port ``prior_slot_i``, which inside the engine is a register
of the convergence control.

The whole engine is timed with ``make synth-unit SYNTH_TOP=fbp_engine``. Its
synthesis estimate meets the clock with 3 ps to spare, on a path from the beat
flags to ``lane_delta_q`` (``R + 6``). Most signals between the walker, the
datapath and the control leave a register of the sending unit and cross one
border before the next register. Three kinds of path cross two borders in one
cycle:

- the end of an iteration, which the control decides from the write stage's
  flags as they arrive, and which returns as the snapshot, the squash and the
  walker's stop,
- the unload's decision row, which the control addresses in the datapath and
  reads back into its output flit,
- the leg's ``gamma``, which the walker selects with the control's tag of
  slot 0 and sends to the banks.

From the write stage's flags, the end of an iteration reaches the walker's
``read_addr_q`` with 170 ps to spare, the datapath's ``flags_q`` with 549 ps
and the banks' ``decision_q`` with 834 ps, on the netlist as written.
The table gives the worst path into the registers at the borders, on the
netlist as written.

.. list-table::
   :header-rows: 1

   * - endpoint
     - startpoint
     - slack (ps)
   * - walker prior RAM read registers
     - control ``prior_slot_q``
     - 238
   * - datapath ``init_mech_q``
     - control ``prior_slot_q``
     - 425
   * - datapath ``init_prior_q``
     - datapath ``init_mech_q``
     - 1,410
   * - datapath ``flip_q``
     - bank ``write_select_q``
     - 310
   * - control ``flip_seen_q``
     - datapath ``flip_q``
     - 1,385
   * - datapath ``flags_q`` (squash)
     - control ``job_state_q``
     - 480
   * - bank ``decision_q`` (snapshot)
     - control ``job_state_q``
     - 765
   * - walker ``read_slot_q``, ``running_q``
     - control ``job_state_q``
     - 243, 306

The control's leg-end register holds the same value as the datapath's
write-stage flag, and the flattened engine merges the two. The full-size
synthesis keeps the walker and the datapath as modules, so the register
stays in the control there.

The same run times the check-node stages between the bank addresses and the
write crossbar, on the netlist as written.

.. list-table::
   :header-rows: 1

   * - endpoint
     - stage
     - slack (ps)
   * - ``bank_entry_q``, ``bank_lane_q``
     - bank addresses (``R - 1``)
     - 476, 591
   * - ``lane_post_q``
     - read crossbar (``R + 1``)
     - 134
   * - ``tree_magnitude_q``
     - variable-to-check messages (``R + 2``)
     - 246
   * - ``middle_*``, ``prefix_q``, ``suffix_q``
     - scans (``R + 3``, ``R + 4``)
     - 32, 99, 128
   * - ``magnitude_o``
     - whole check (``R + 5``)
     - 676
   * - ``lane_delta_q``, ``message_write_q``
     - new messages (``R + 6``)
     - 111, 245
   * - ``write_pad_delta_q``
     - write crossbar (``R + 7``)
     - 420
