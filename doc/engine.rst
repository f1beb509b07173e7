Engine
======

An engine decodes one job at a time. ``fbp_engine`` joins three units: the
graph walker (``fbp_graph_walker``) holds the engine's replica of the profile
tables and issues one beat per cycle, the check-node datapath
(``fbp_bp_engine``) holds the posteriors and messages and applies the
min-sum update of every beat, and the convergence control (``fbp_conv_ctrl``)
receives the job packet, counts iterations, tests convergence, ends the job
and sends the result packet. The datapath is split into the posterior bank
(``fbp_bp_bank``, 160 instances) and the segmented min1/min2 tree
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

The parameters are ``CFG``, ``ENGINE_ID``, ``BANK_COUNT`` and the flit types
``job_flit_t``, ``table_flit_t`` and ``result_flit_t``, which default to the
package values and types. ``BANK_COUNT`` is changed only by the reduced-size
builds used for layout.

Posterior banks
---------------

The posteriors of a window are held in 160 banks (``BANKS``), 32 more than
the lanes, so that the edges of a round slice can be packed into seven beats.
Mechanism ``m`` of window slot ``t`` has the linear index ``g = 289 t + m``
(the slot stride ``SLOT_STRIDE``) and is placed in bank ``g mod 160`` at
entry ``g div 160``. Index 288 of every slot is unused. A bank holds 15
entries at ``W = 8`` (``bank_entries``), and a window slot covers at most two
entries of any bank. The history rounds have ``t`` from -6 to -1 and take the
entries -11 to -1 (``history_entries``), which hold the committed decisions
of the job packet as single bits. A bank reads its history bits and its
posteriors through one address, the entry plus 11.

An edge of a beat in slot ``s`` reaches mechanism ``m`` of slot
``t = s - back``, so its index is ``289 s + x`` with ``x = m - 289 back``.
Each lane carries the key ``k = x mod 160`` and the quotient
``q = x div 160``, rounded down (-11 to 1), and both are fixed by the
profile. With the slot constants ``rs(s) = 289 s mod 160`` and
``qs(s) = 289 s div 160``, the edge is in bank ``(k + rs(s)) mod 160`` at
entry ``q + qs(s)``, plus one when ``k + rs(s)`` is 160 or more. A lane is a
history lane exactly when ``back > s``, so the sign of its entry follows
from its class.

.. list-table::
   :header-rows: 1

   * - slot ``s``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``rs(s)``
     - 0
     - 129
     - 98
     - 67
     - 36
     - 5
     - 134
     - 103
   * - ``qs(s)``
     - 0
     - 1
     - 3
     - 5
     - 7
     - 9
     - 10
     - 12

Two edges of a beat share a bank exactly when their keys are equal, in
whatever slot the beat is issued. The profile compiler gives the edges of a
beat distinct keys, the store refuses a profile that does not, and the
datapath asserts it (``bank_conflict_a``). A full beat leaves 32 banks idle.
The reduced-size builds for layout have 32 lanes and 40 banks and cannot
decode the shipped profiles.

Table replica
-------------

The replica is the walker's submodule ``fbp_graph_walker_table``, which
holds the tables, their write path and the stage that forms the lane keys,
and offers the walker a read port for beats and one for priors. The slot
headers and the phase headers (mechanism and beat counts and the
``continued`` flags) are kept in flops. Beats and priors are held in
RAMs behind ``fbp_ram_1r1w``.
Because the RAMs have no write mask, the beats are stored in 64 RAMs of two
lanes each (256 words of 70 bits, addressed by profile, phase and beat) and
the priors in 24 RAMs of one image word each (32 words of 60 bits, addressed
by profile and phase). A lane is stored in 35 bits: its 22 bits without the
reserved ones, its bank key (8 bits) and its quotient (5 bits). The RAM
wrapper builds each beat RAM from four macros of 128 by 64 bits.

Every table flit is registered as it enters the replica (``table_valid_q``,
``table_flit_q``), so no logic of the walker lies behind its table ports. A
beat then passes a second register stage before it reaches the beat RAMs, and
between the two each of its two lanes gets its key and quotient. The
mechanism is reduced by two compare-and-subtract steps, ``289 back`` is split
into a bank part and a row part that are constants for each lookback, and one
borrow joins the two, so the write path has no divide and no long carry. The table takes beat words of up to 8 beats a phase
(``IMAGE_BEATS``), because the store accepts an image before its activation
check refuses a slice of more than 7 beats, and the walker asserts that no
beat flit past beat 7 arrives (``beat_index_a``). It also asserts that no
running window has a slot of more than 7 beats (``slot_beats_a``) or more
than ``7 W`` beats in all (``window_beats_a``).

Table writes use the write ports only and the walker and the initialisation
use the read ports only, so a table write never waits for the decoder and
``table_ready_o`` is high in every cycle after reset. The engine takes the
slot header, phase header, beat and prior kinds and ignores the others. A
fence is acknowledged from a register two cycles after it is accepted. A beat
accepted in the cycle before the fence is written at the end of the cycle
before the acknowledgement, so a read in the acknowledgement's cycle already
sees it, and flits of the other kinds are written a cycle sooner than beats.

Walker clocks
~~~~~~~~~~~~~

The walker has a second clock input, ``issue_clk_i``, for its issue side:
the slot counter and restart legs, ``gamma_q``, the registered beat read,
``issue_q``, the per-lookback registers, the slot's detector bits and every
per-beat output register. The table replica, the copy of the tags and window
length, the window layout and the prior reads run on ``clk_i``, so a table
write, a job's load and its initialisation never need the issue clock. The
beat RAMs read on ``clk_i`` with their enable and address taken from issue
registers. ``fbp_engine`` connects ``issue_clk_i`` to ``clk_i`` (see Clock
gating).

Job reception and initialisation
--------------------------------

The packet is stored flit by flit: header, tags, ``N`` syndrome flits, ``N``
enable flits and 14 history flits, with ``N`` taken from the header's W. The
control sends the tags and the window length to the walker from registers of
its own, a cycle behind those of the packet, and raises the load with them,
two cycles after the tags arrive. The walker keeps its own copy of the tags and
the window length, a cycle later again, and registers the load. Three cycles
after the tags arrive, it latches the beat and mechanism counts and
``alpha`` of every slot from its copy, a cycle later the first and last beat
of every slot and the window's beat count, and a cycle after that the
iteration length.

The posteriors are initialised one window slot per cycle from that slot's
288 priors (one read of the prior RAMs), for the ``W`` slots of the build's
longest window (``CFG.window_rounds``). Each bank entry has a fixed slot and
mechanism, and a slot writes at most two entries of a bank, so
initialisation needs no crossbar. The control issues the prior reads with
the load, two cycles after the tags arrive, from a slot register of its own,
apart from the count that ends the initialisation. The walker registers each
read with its slot and takes its RAM address from the copy of the tags, so
that ``tags_i`` drives nothing but that copy. The first read, of slot 0,
comes with the load, before the copy holds the job's tags, and is addressed
from slot 0 of the copy in the next cycle. Every later read is registered
with its address. It passes the registered read on to the datapath as the
initialisation request, with the slot's mechanism count from its phase
table, a cycle before the priors arrive. The datapath registers the request,
masks the priors with the mechanisms below the count as they arrive, and
registers them before they fan out to the banks. The banks select the slot a
cycle later with registered one-hot vectors. A bank writes a slot's
posteriors three cycles after the walker's request, so the initialisation
ends ``W + 5`` cycles after the cycle that accepts the tags (13 at
``W = 8``). Decoding starts when the packet is complete, the initialisation
is done and the previous result has left the engine. The packet ends at
least 18 cycles after its tags flit (26 at ``W = 8``), so the initialisation
never delays the start of decoding. The control stores the tags, syndrome
and enable bits of ``W`` slots, and its ports to the walker carry eight
slots, the rest of them zero. ``job_ready_o`` is high while no packet is
stored or decoded, which includes the unload of the previous job.

Pipeline
--------

The walker runs a slot counter from 0 to ``L - 1`` with ``L = max(B_total,
17)``. Position ``j`` below ``B_total`` issues beat ``j`` of the window, whose
slot is the number of slots that end at or before ``j``. The slot and beat RAM
address of a position are formed in the cycle before the counter reaches it,
for both positions it can take next (0 and one step on), and registered, so
the beat RAMs are addressed from flops. In the cycle after the read the
beat RAM returns 128 lanes, and every lane gets its class and, for the first
lane of a check, the syndrome and enable bits of its detector. The key and
quotient come from the RAM word as they are, and the walker registers them
with the classes and the beat's slot (``R - 2``). It asserts that every
active or history lane has a key below 160, a quotient from -11 to 1 and
``k + 160 q = mech - 289 back`` (``lane_layout_a``).

In the next cycle (``R - 1``) bank ``b`` takes the lane whose key equals
``(b - rs(s)) mod 160`` for the beat's slot ``s``, and forms its address from
that lane's quotient plus ``qs(s) + 11``, and one more when ``b < rs(s)``.
Both constants are tables of the bank and slot fixed at elaboration and
selected by the slot, so the stage decodes the keys, selects one lane a bank
and adds a constant to a five-bit quotient, with no divide and no long carry.
The bank also keeps the number of its lane for the write crossbar and whether
the lane is active. In the same cycle every lane forms its own bank
``(k + rs(s)) mod 160`` for the read crossbar, which takes the 160 bank
outputs to the 128 lanes at ``R + 1``. The write crossbar takes the 128 lane
deltas to the 160 banks at ``R + 8``.

Each beat also carries its ``continued`` flag, bit ``b`` of its phase
header's ``continued`` field. The walker clears a flag that a phase header
sets on its last beat when the header is written, so a check never runs from
one slice into the next. The flags of every window slot are latched with the
load, like the beat counts, and the flag of a beat is picked in the cycle of
its RAM read with the slot counter and the registered slot, because the
registered read address already drives every beat RAM. The flag travels with
the beat's other flags down the pipeline, and the datapath marks a beat as
joined when the beat one slot ahead of it is valid and continued.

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
     - lane classes, keys and quotients, syndrome lookup
   * - ``R - 1``
     - bank addresses from the lane keys (one-hot select per bank), each lane's bank
   * - ``R``
     - posterior and history read in every bank
   * - ``R + 1``
     - read crossbar (160 banks to 128 lanes), message row read
   * - ``R + 2``
     - ``V = sat_M(P - C_old)``, sign, magnitude and parity inputs
   * - ``R + 3``
     - segmented prefix and suffix scans, steps of 1 and 2 lanes
   * - ``R + 4``
     - scan steps of 4 and 8 lanes
   * - ``R + 5``
     - min1, min2, index and parities of each segment at every lane
   * - ``R + 6``
     - merge stage: split checks joined across beats, ``min1`` or ``min2`` chosen per lane
   * - ``R + 7``
     - ``floor(alpha min / 16)``, new message, delta, unsatisfied checks
   * - ``R + 8``
     - message row write, write crossbar (128 lanes to 160 banks)
   * - ``R + 9`` to ``R + 15``
     - delay registers, the last of which is the bank's decoded write entry
   * - ``R + 16``
     - ``P = sat_Q(P + delta)`` in the bank, sign change detection

A beat's update lands 16 cycles after its read, so a beat issued at slot
``n`` sees the updates of every beat up to ``n - 17`` and no later, which is
the slot rule with ``D = 17`` (``PIPE_DEPTH``). Invalid lanes and the first
lane of a check bound the segments of the scans, and a masked or history lane enters the tree
with the magnitude ``M + 1`` so that it never becomes ``min1``. Messages of
the first iteration of a leg are read as zero, so the message RAM is never
cleared. The message RAM has one row per beat of the build's longest window
(56 rows at ``W = 8``, seven beats a slot).

Split checks
~~~~~~~~~~~~

A continued beat is full, and its last check goes on in lanes 0 and up of the
next beat of the same slice, which is always issued in the next slot. The scans
treat each beat on its own, so at ``R + 5`` each part of a split check holds
the partial of its own lanes: ``min1``, ``min2``, the index of ``min1``, the
message-sign parity (with the syndrome and history terms), the hard-decision
parity of the posteriors read and the enable. Because the scans reach 16
lanes and a check has at most 12, the first segment of a beat lies in lanes 0
to 15 and the last in the top 16 lanes.

The merge stage at ``R + 6`` sees three beats at once. The beat in the stage
holds its segment partials in ``total_q``, the beat one slot behind holds the
partial of its first segment in the suffix register of lane 0, and the beat
one slot ahead left the partial of its last segment in ``open_tail_q``. A
lane of the last segment of a continued beat combines its partial with the
next beat's first segment, and a lane of the first segment of a joined beat
combines the previous beat's last segment with its own. The earlier part
always goes first, so a tie on ``min1`` keeps the lower position. Both parts
then hold the same ``min1``, ``min2``, index, parities and enable. Lane numbers
identify the position of ``min1`` without the beat, because the two parts of
a check of at most 12 lanes never share a lane number. Every input of the
stage is a register and each lane has at most one combine before the
``min1`` or ``min2`` selection, as the single-beat path had at ``R + 5``.

Each edge keeps its own beat's slot, row and update. The syndrome and enable
enter at the check's first lane, which lies in the continued beat, and the
history terms of both parts enter the parities. A check is counted for the
unsatisfied flags at its last lane, so a split check is counted once, by the
joined beat that closes it, and lane 127 of a continued beat is never
counted.

The two beats of a split check belong to one slice and one iteration, and
they are always in flight in neighbouring stages. The last beat of a slice,
and so of an iteration and a leg, is never continued. An iteration therefore
completes between two whole split checks, and no split check is in flight at
a leg switch. The datapath asserts that a joined beat directly follows its
continued beat and never starts an iteration (``split_pair_a``,
``split_iteration_a``), and the check tree asserts the same on its own ports
and merge registers (``joined_follows_a``, ``merge_follows_a``,
``merge_iteration_a``). The walker asserts that a continued beat is full and
followed by the next beat of its slice, and that lane 0 of that beat
continues the check.

A squash clears every stage at once and also holds back the update at
``R + 16`` in its own cycle. The squash is the control's ``stop_q``, a cycle
after the job ends, so the update of the cycle in which the job ends still
lands and can be the first part of a split check whose second part is held
back. This is harmless because no decision bit is copied after the job ends
and the next job initialises every posterior.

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
``i`` converged, its budget is reached, or a revoke is pending. The datapath
sends the start mark, its parity and the leg flags of the update stage a
stage early, and the control registers them, so the completion and the
snapshot are decided from the control's own registers. The walker runs
ahead into iteration ``i + 1``, and that work is squashed when the job ends.
The walker and the datapath take the end of the job from a register of the
control, a cycle after it is decided. The walker issues one more slot in that
cycle and one more update lands in the banks, but no decision bit is copied
after the job ends, so neither reaches the result.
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
mark, and stops. The leg-end mark leaves the datapath a stage before the
update stage and is registered in the control, where it meets the start
mark. When that mark completes the iteration and the job goes on, every
posterior is replaced by ``sat_Q(prior + floor(gamma (P - prior) / 16))`` in
its bank, one window slot per cycle, and the walker restarts its slot count
with messages read as zero.

The control issues the prior reads of the blend from the cycle after the
leg's last iteration completes, and the walker registers them as it does for
a job's initialisation. The control sends the resume with the last of these
reads, and the walker registers it too. The first beat of the next leg reads
the banks two cycles after the last blend write. A switch takes ``W + 23``
cycles from the last slot of a leg to the first slot of the next, which is
31 cycles at ``W = 8`` and within the 32-cycle bound of the decoding
algorithm (Iteration budget and restart legs).

A window slot covers at most two consecutive entries of a bank, so a bank
has two blend units and entry ``e`` is blended by unit ``e mod 2``. In the cycle after the slot's ``init`` pulse a unit
selects its entry and registers ``P - prior`` and the prior. The product,
shift and saturation follow in the next cycle, which writes the entry.

Result packet
-------------

The result header is latched when the job ends, so the next packet can be
stored during the unload. The unload sends the header and then
``ceil(288 n / 128)`` rows (at most 18, ``DECISION_ROWS``), where bit ``i``
of row ``k`` is packet bit ``p = 128 k + i`` of slot ``s = p div 288``, held
at ``g = p + s``, in bank ``g mod 160`` at entry ``g div 160``. The datapath
forms each row in packet order with a fixed selection per bit and row, and
the control clears the bits at or beyond ``288 n``. The row address has its
own width (``DECISION_ROW_W``, five bits), apart from the bank entries. Decisions of
mechanisms beyond a phase's count are zero because their posteriors start and
stay at zero. The output register holds the flit until ``result_ready_i``.
The datapath registers the row that the control addresses, so the control
addresses the row of the next flit: one row on in a cycle in which the output
register takes a flit, and the same row otherwise.

Clock gating
------------

The datapath (``fbp_bp_engine`` with its banks, crossbars, check tree and
message memory) runs on ``datapath_clk``, which ``fbp_engine`` takes from
``clk_i`` through ``fbp_clock_gate`` with the test enable tied low. The
walker, the control, the job and result channel ends and the sideband
registers stay on ``clk_i``, so table writes, starts, grants and revokes are
taken whether the gate is on or off.

The walker's issue side has its own clock input but is not yet gated. With
``issue_clk_i`` on ``datapath_clk``, the engine's unit test and vectors pass,
but the top-level test ``random_init`` fails: the block's synchronised reset
can start low from the random initial state, so in two-state simulation it
never falls, and the gated issue registers keep their random state while the
walker's lane assertions run on ``clk_i``. The hardware's asynchronous reset
has no such gap.

The enable is the control register ``clock_enable_q``, seen in
``fbp_engine`` as ``datapath_clock_enable``. It is set in the cycle after
any of the following is true, and it stays set for four more cycles after
the last of them:

- a job flit is taken, or a job is loading, stored or decoding
- the job ends (``stop`` or ``stop_q``) or its result is unloaded
- a load, a prior read, an initialisation request or a blend is in flight

The gate's latch takes the enable in the low phase, so the first gated edge
of a job comes one cycle after the edge that takes its first flit. The
datapath's first input of a job is the initialisation request, which comes
at least three cycles later. The four cycles of hold let the initialisation
and blend stages of the datapath write the banks after the control's
request has ended, which matters when a revoke ends the job during a leg
restart. The gate stays on through the unload, because the datapath
registers each decision row. A result flit that waits at a held result port
does not keep it on.

The reset is asynchronous and reaches the gated registers with their clock
off. The pipeline's valid flags have a reset and are cleared by the squash
at the end of every job, so the stopped pipeline holds no beat, and its data
registers keep their values until the next job. The check tree's merge flags
(``continued_q``, ``joined_q``) have a reset too, because the clock stays off
from reset to the first job and ``merge_follows_a`` reads them.

The engine checks the gate in every simulation:

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``datapath_clock_idle_a``
     - the enable is low once ``sched_o.idle`` has been high for 15 cycles with no flit taken
   * - ``datapath_clock_job_a``
     - the enable is high in the cycle after a job flit is taken
   * - ``datapath_clock_input_a``
     - the enable is high while a load, prior read, initialisation, start, stop, issued slot,
       snapshot or blend reaches the datapath
   * - ``datapath_clock_unload_a``
     - the enable was high two cycles before each new result flit

The SDC sets a clock gating check of 50 ps setup and 20 ps hold on the
gates' enables. The ``clock_gate`` case of the engine's unit test holds the
engine idle for 2,000 to 5,000 cycles, once with a profile load and once
with a reset in the stretch, and fails on any gated edge after the engine
has reported idle for 16 cycles. A job follows each stretch at once, and
every test of the unit requires a gated edge at the end of the cycle after
the one that takes a job's first flit.

Cycle counts
------------

An iteration takes ``L`` cycles and iterations follow one another without a
gap. From the first posterior read of a job to the completion of its last
iteration, ``i`` iterations take ``i L + 17`` cycles. Beyond the iterations, a
job's occupancy is the packet (28 cycles at ``W = 8``), the start of decoding,
the drain of the pipeline (17 cycles from the read of the last slot to the
completion) and the unload of 19 flits.

``sched_o.ending`` is high from the cycle after the job ends until its last
result flit has left, and the next packet can be received in that time. A job
that ends as an iteration completes, which includes a revoke held for the
guaranteed iterations, raises ``ending`` in the cycle of that iteration's
``iteration_done`` pulse. A revoke pulse that reaches a decoding job past its
guaranteed iterations ends it in the cycle after the pulse, and with a ready
result port the last result flit is offered ``2 + result_flits(C)`` cycles
after the pulse.

The figures below were measured on this tree. The testbench checks the
iteration time, the leg switch bound and the revoke time on every seed, and
fails the run if one is missed.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - make target
   * - 12 iterations of the stored 12x18 honeycomb image (56 beats, 7 a slot) with split checks, first posterior read to the last completion
     - 689 cycles (672 + 17), seeds 1 to 3
     - ``make test-engine`` (test ``occupancy``)
   * - occupancy of the same jobs, first flit of the 28-flit packet to the last result flit, result port always ready
     - 735, 741 and 735 cycles (seeds 1, 2 and 3), against the scheduling chapter's charge of 754
     - ``make test-engine`` (test ``occupancy``)
   * - the same image with 3 and 5 extras over three leg switches (15 and 17 iterations), first posterior read to the last completion
     - 947 and 1,059 cycles, seeds 1 to 3
     - ``make test-engine`` (test ``occupancy``)
   * - occupancy of those jobs, as above
     - 990, 993 and 997 cycles with 3 extras (charge 1,018), 1,105, 1,109 and 1,100 with 5 extras (charge 1,130), seeds 1, 2 and 3
     - ``make test-engine`` (test ``occupancy``)
   * - leg switch, last slot of a leg to the first slot of the next, ``W = 8``
     - 31 cycles, the longest of 12, 11 and 11 switches (seeds 1, 2 and 3)
     - ``make test-engine`` (test ``split_checks``)
   * - revoke pulse past the guaranteed iterations to the last result flit
     - ``2 + result_flits(C)`` cycles (21 at ``C = 8``) on every timed revoke, 9, 7 and 5 of them on seeds 1, 2 and 3
     - ``make test-engine`` (test ``extras_revoke``)
   * - decisions, iterations and flags against the reference model, 22 vector sets at each message width 5 to 8
     - 22 of 22 sets bit-exact at each width (88 of 88), ``split_full`` with the stored 12x18 image of seven beats a slice among them
     - ``make test-engine-vectors``

Timing
------

The engine is timed alone with ``make synth-unit SYNTH_TOP=fbp_engine``, at
the ASAP7 slow corner against ``syn/fbp_top.sdc`` (1,667 ps), with the beat
and prior tables as macros that carry their own pin timing. With 160 banks
and seven beats a slot, the synthesis estimate, which counts the buffers that
layout adds, meets the clock with 9 ps to spare (1,008,164 cells, 149,978 of
them registers). Before the banks grew from 128 to 160 it met with 8 ps
(870,532 cells). Its latest path runs from a bank's ``gamma_q`` through the
restart blend to ``post_q``.

The table gives the worst path into each endpoint group of
``syn/fbp_engine.paths`` on the netlist as written, before any buffering, from
the same run.
The ports carry the SDC's 400 ps input delay, where inside a full build
they are driven by registers.

.. list-table::
   :header-rows: 1

   * - endpoint
     - stage
     - worst startpoint
     - slack (ps)
   * - walker ``read_*_q``
     - slot and beat RAM address of the next position (``R - 4``)
     - walker ``read_addr_q``
     - -10,274
   * - walker ``slot_end_q``
     - slot bounds after a load
     - walker ``slot_beats_q``
     - 99
   * - walker ``iteration_last_q``
     - iteration length after a load
     - walker ``slot_end_q``
     - 1,057
   * - walker ``issue_q``
     - beat RAM read and continued flag (``R - 3``)
     - walker ``read_slot_q``
     - 165
   * - walker ``lane_*``
     - lane classes, keys and quotients, syndrome lookup (``R - 2``)
     - beat RAM read row register
     - 268
   * - walker ``slot_syndrome_q``
     - detector bits of the beat's slot
     - walker ``read_slot_q``
     - 424
   * - ``bank_entry_q``, ``bank_lane_q``
     - bank addresses (``R - 1``)
     - walker ``beat_slot_o``
     - 26, 322
   * - ``lane_post_q``, ``lane_history_bit_q``
     - read crossbar (``R + 1``)
     - ``lane_bank_q``
     - 152, 379
   * - ``tree_magnitude_q``
     - variable-to-check messages (``R + 2``)
     - ``flags_q``
     - 265
   * - check tree ``middle_*``, ``prefix_q``, ``suffix_q``
     - scans (``R + 3``, ``R + 4``)
     - ``tree_magnitude_q``, ``middle_*``
     - 39, 97, 146
   * - check tree ``total_q``, ``*done_q``
     - whole segment (``R + 5``)
     - ``suffix_q``, ``lane_valid_q``
     - 833, 831
   * - check tree ``magnitude_o``, parity outputs
     - merge stage (``R + 6``)
     - ``open_tail_q``, ``continued_q``
     - 575, 1,139
   * - check tree ``open_tail_q``
     - last segment kept for the next beat (``R + 6``)
     - ``total_q``
     - 1,446
   * - ``lane_delta_q``, ``message_write_q``
     - new messages (``R + 7``)
     - ``flags_q``
     - 22, 210
   * - ``write_pad_delta_q``
     - write crossbar (``R + 8``)
     - ``bank_lane_q``
     - 436
   * - bank ``write_select_q``
     - decoded write entry (``R + 15``)
     - ``flags_q``
     - 1,102
   * - bank ``post_q``
     - update (``R + 16``) and restart blend
     - bank ``gamma_q``
     - -260
   * - bank blend unit registers
     - restart blend, first cycle
     - ``init_select_q``
     - 520
   * - bank ``read_post_o``
     - posterior read (``R``)
     - ``bank_entry_q``
     - 1,033
   * - control registers
     - control
     - control ``extras_q``
     - 171

The registers ``read_addr_q`` drive the address pins of all 64 beat RAMs, and
their figure as written is the unbuffered fanout of the macro pins behind one
inverter. The banks' ``gamma_q`` registers hold the same value and are merged
by synthesis into one, whose unbuffered fanout to the 320 blend units gives
the figure of ``post_q``. The estimate buffers both nets and meets. The walker
takes the continued flag of a beat from the slot counter and the flags latched
with the load, never from ``read_addr_q``, to keep that flag off this net.

The figures above are from the tree before the walker's table ports and tags
were registered. On this tree the same run meets the clock with 3 ps to spare
(985,310 cells, 138,540 of them registers). Its latest path runs from the
walker's ``beat_slot_o`` to a bank's ``bank_entry_q`` (``R - 1``), 0.2 ps as
written, and ``post_q`` is -182 ps as written. The first four rows of the
next table were measured in this run, and the others in the run above.

Registered borders
~~~~~~~~~~~~~~~~~~

Every signal between the walker, the datapath and the control leaves a
register of the sending unit and crosses one border before the next
register. Where the logic behind a border is deep, the signal is registered
again as it enters, and the sending unit issues it a cycle ahead where the
cycle counts.

.. list-table::
   :header-rows: 1

   * - signal
     - registered in
     - cycle
     - worst slack into the register (ps)
   * - table flit and valid
     - walker ``table_flit_q``, ``table_valid_q``, sent from the table network's last channel stage
     - table writes land a cycle later, and the fence acknowledgement stays two cycles after the fence is accepted
     - 1,157 from the port, with the SDC's input delay
   * - load, tags and window length
     - walker ``load_q``, ``tags_q``, ``window_rounds_q``, sent from the control's ``load_out_q``, ``tags_out_q``, ``window_out_q``
     - the layout follows a cycle later, long before a job can start
     - 1,462, 1,495 (``slot_mechs_q`` behind them 625)
   * - prior read and its slot
     - walker ``prior_read_q``, ``prior_slot_q``, ``prior_addr_q``
     - the control issues a job's reads with the load, and the first takes its address from the walker's ``tags_q`` a cycle later
     - 1,152 (prior RAM read registers behind them 337, from ``load_q`` through the first read's address)
   * - mechanism count of the request
     - datapath ``init_count_q``
     - the priors are masked as they arrive, a cycle later
     - 777 from ``load_q`` (``init_prior_q`` behind it 556)
   * - detector bits of the beat's slot
     - walker ``slot_syndrome_q``, ``slot_enable_q``
     - taken with the beat read, beside ``issue_q``
     - 424 (``slot_syndrome_q``)
   * - resume after a blend
     - walker ``resume_q``
     - the control issues it with the last blend read
     - 1,475
   * - the leg's ``gamma``
     - walker ``gamma_q``
     - read only at the next blend
     - 1,070 (bank ``gamma_q`` behind it 1,496)
   * - start mark, parity and leg flags of the update stage
     - control ``write_mark_q``, ``write_parity_q``, ``write_leg_first_q``, ``write_leg_end_q``
     - the datapath sends them a stage early
     - 1,466
   * - end of the job, to the walker and the squash
     - control ``stop_q``
     - none, both stop a cycle late
     - 293 (walker ``running_q`` 557, datapath ``flags_q`` 914)
   * - decision row of the unload
     - datapath ``decision_o``
     - the control addresses the row of the next flit
     - 231 from the port ``result_ready_i`` (control ``result_flit_o`` 561)

The snapshot is a gate of three control registers (``job_state_q``,
``write_mark_q``, ``write_leg_first_q``) and reaches the banks'
``decision_q`` with 748 ps to spare. The walker's ``start_i`` is a gate of
control registers and its ``guaranteed_i`` a control register. No signal
crosses two borders in one cycle.

Walker and datapath kept as modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full-size synthesis keeps the walker and the datapath as modules, each
built once for the four engines, and its estimate gives every port of a kept
module a time by which it must arrive or be ready. A path that leaves a
register in one unit and meets deep logic behind the border of the next can
then miss at the port although the flattened engine meets. The engine alone
is synthesized the same way with ``make synth SYNTH_TOP=fbp_engine
SYNTH_KEEP="fbp_bp_engine fbp_graph_walker"``, whose log lists, for each kept
module, the latest paths through its ports. With 160 banks and seven beats a slot, its estimate meets with 46 ps to
spare (987,545 cells, 138,523 of them registers). The latest path runs from
``flags_q`` through the new messages to ``lane_delta_q`` (``R + 7``). The
latest paths through the ports of the kept modules leave the walker's
``slot_valid_o`` (-19.2 ps) and ``lane_history_o`` (-13.8 ps) and the
datapath's ``decision_o`` (-12.3 ps), and the latest between units carry the
control's history bits into the datapath (-6.2 ps at ``history_i``) and the
walker's lane classes into it (-6.1 ps at ``lane_active_i``). Before the
banks grew, this estimate met with 15 ps (829,011 cells).

On this tree, with the walker's table ports and tags registered, the same run
meets with 20 ps to spare (985,859 cells, 138,605 of them registers), and its
latest path is the same. The table flit and ``tags_i`` are no longer among the
latest port paths, and ``table_valid_i`` reaches its register with 56 ps to
spare. The walker's ``slot_valid_o`` (-15.1 ps) and ``lane_history_o``
(-14.3 ps) and the datapath's ``decision_o`` (-12.3 ps) are still late. The
mechanism count of the initialisation request now leaves the walker through
the first read's address select and meets at the datapath's
``init_request_mechs_i`` by 4 ps.

In the last full-size synthesis (``make synth SYNTH_TOP=fbp_top``), every
late path crossed a port of the walker: from the table network's
``head_flit_q`` to ``table_flit_i`` (-58 ps), from the control's
``tags_out_q`` to ``tags_i`` (-14.6 ps), and from the walker's output
registers to ``slot_valid_o`` and ``lane_history_o`` (-14.7 ps). The walker
now registers the table flit and its valid as they enter, and ``tags_i``
drives only the walker's copy of the tags (Table replica, Job reception and
initialisation), so neither port has logic behind it. ``slot_valid_o`` and
``lane_history_o`` already leave registers, and the logic behind them lies
in the datapath, which is unchanged. The full-size synthesis has not been run
on this change.
