Formal proofs
=============

The scheduler, the commit unit and the window manager with the commit unit
are proved with SymbiYosys at small sizes, beside the proofs of the elastic
fabric. Each proof places the units in a wrapper (``fbp_fair_sched_proof``,
``fbp_commit_proof``, ``fbp_commit_once_proof``, ``fbp_window_once_proof``)
that drives their inputs from free signals under the environment assumptions
below, and checks them with a checker module (``fbp_fair_sched_check``,
``fbp_commit_check``, ``fbp_commit_once_check``) that watches the units' ports
only. A checker carries each property twice: as a clocked assertion of one
expression, which the proof reads, and as a concurrent SVA property under
```ifndef FORMAL``, which the simulations run. Every proof resets the units in
its first cycle and leaves ``rst_ni`` free afterwards. ``make formal`` runs
every ``.sby`` file in ``dv/formal``, the longest first (see Run time).

The wrappers of the commit unit and the window manager share four models:
the register unit's halt, flush and epoch rules (``fbp_proof_control``), a
consumer that stalls for a bounded time (``fbp_proof_stall``), the result
network's packet sender (``fbp_proof_result_source``) and the round source
(``fbp_proof_rounds``). The two wrappers of the window manager are built on
one harness (``fbp_once_harness``), which holds the window length and commit
depth with their assumption, the register unit, the round source, the grant
rule, the engines' job slots, the window manager with its checker, its
lemmas (``fbp_once_job_lemmas.svh``) and the pointer lemmas and cover
properties (``fbp_commit_once_reach.svh``). Each wrapper adds its own commit
side and the lemmas on it.

Proofs
------

.. list-table::
   :header-rows: 1

   * - proof
     - size
     - engine and depth
     - properties
   * - ``sched_safety``
     - 2 patches, 2 engines, ``job_stages`` 2
     - bounded model check, depth 30, in three tasks (see Run time)
     - grant only to a waiting request, only to a free engine, one sideband
       start per grant, extras within the headroom, no extras or pass while
       another request has entered the timetable, extras and pass within the
       deadline by rule 2 with its margin,
       grants at least ``GRANT_SPACING`` cycles apart, occupancy equal to the
       flits in the channel plus the drain events in the pipe
   * - ``sched_wait``
     - 2 patches, 2 engines, reduced charges (see below)
     - bounded model check, depth 32
     - every waiting request is granted within 24 cycles
   * - ``commit_order``
     - 2 patches, commit depth 1 to 2, reduced package (see below)
     - bounded model check, depth 16
     - records and decision transfers owed, their fields, round order,
       transfer length, response within 8 cycles
   * - ``commit_order_cover``
     - as ``commit_order``
     - cover, depth 16
     - a second decision record of patch 0
   * - ``commit_once``
     - window manager, its sender and the commit unit, 2 patches, 2 engines,
       W of 2 and 3, C of 1 and 2, reduced package (see below)
     - bounded model check, depth 30
     - every job packet, decision transfer and decision record of a patch
       covers the oldest uncommitted rounds in arrival order, with the window,
       commit depth and final flag that the interface chapter gives, one job
       open per patch, one transfer per job, no record that no job owes
   * - ``commit_once_prove``
     - as ``commit_once``
     - k-induction (smtbmc with yices), unbounded, base case and step of 3
       cycles
     - as ``commit_once``
   * - ``window_once_prove``
     - window manager and its sender, the engines and the commit unit
       replaced by a model, sizes as ``commit_once``
     - k-induction (smtbmc with yices), unbounded, base case and step of 3
       cycles
     - as ``commit_once``, without the records
   * - ``commit_once_cover``
     - as ``commit_once``
     - cover, depth 30
     - the cases that ``commit_once`` reaches (see below)
   * - ``window_once_cover``
     - as ``window_once_prove``, patch 1 idle and engine 0 alone
     - cover, depth 44
     - every case of the table below
   * - ``osd_eliminate``
     - ``fbp_osd_eliminate``, ``CANDIDATES`` 4, ``ROWS`` 6
     - bounded model check, depth 10
     - a found solution reproduces every loaded row and equals the reference
       elimination's, no solution only outside the span of the columns,
       done within ``M + 4`` cycles of the start and only during a pass (see
       Ordered-statistics elimination)
   * - ``osd_eliminate_control``
     - as ``osd_eliminate``
     - bounded model check, depth 30
     - done within ``M + 4`` cycles of the start and only during a pass
   * - ``osd_eliminate_cover``
     - as ``osd_eliminate``
     - cover, depth 16
     - a rank-deficient system solved, no solution, an abort mid-pass, a
       pass after which every unpivoted row has syndrome 0

Proofs with reduced sizes read a copy of the package that
``dv/formal/proof_pkg.py`` writes into the proof's own folder when the proof
starts, with the constants listed below changed and every other constant
as shipped.

.. list-table::
   :header-rows: 1

   * - proof
     - constants changed
   * - ``sched_wait``
     - ``CHARGE_LOAD = 3``, ``CHARGE_UNLOAD = 3``, ``PIPE_DEPTH = 4``,
       ``WIND_DOWN = 4``, ``MAX_EXTRA = 2``, ``BEATS_PER_SLICE = 4``
   * - every proof of ``fbp_commit_once_proof`` and ``fbp_window_once_proof``
     - ``DETS_PER_ROUND = 32``, ``MECHS_PER_ROUND = 128``,
       ``HISTORY_ROUNDS = 2``, ``DET_SLOTS = 4``, ``MAX_WINDOW = 4``,
       ``ROUND_W = 4``, ``EPOCH_W = 5``, ``STAMP_W = 4``
   * - ``commit_order``
     - the same but ``EPOCH_W``, which stays at 8 because stray results
       carry epochs up to 100 flushes old

The reduced charges make a job of one round with one guaranteed iteration and
one extra cost at most 18 cycles, so a wait of several reservations fits in
a bounded check. The reduced payload makes a job packet 6 flits and a result
packet 2 to 4 flits, and leaves the control of the window manager and the
commit unit as shipped. A round number of 4 bits still tells apart the 4
rounds that a patch can hold. An epoch of 5 bits repeats only after 32
flushes, which take more than 64 cycles, far beyond the depths of the bounded
checks. In the unbounded proofs the epoch does wrap. In ``window_once_prove``
no job packet or decision transfer of a patch outlives its flush, so no stale
result can meet a repeated epoch, and ``commit_once_prove`` assumes that a
stale job or result is gone within 16 flushes of its patch (see below). The
stamp only feeds the deadlines, which the proof cuts.

Scheduler
---------

An engine is free when its reservation has opened (``LOAD_OVERLAP`` cycles
before it ends), no job placed on it is pending, and it reports ``idle`` or
``ending``. The checker keeps the reservation in cycles since the placement
and compares it with the charge of the scheduling chapter,
``LOAD + G * L_max(W) + X(W, x) + o * T_OSD(W) + D + UNLOAD``, with ``x`` and
``o`` taken from the sideband start and ``L_max(W) = max(7 W, D)``, and cuts it to ``REVOKE_CYCLES`` from the
revocation when the sideband revokes the engine's job. A job is pending from
its grant until the engine reports ``stored``, or leaves idle when it was idle
at the placement, and an engine that reports ``stored`` is not free. Each job
is charged with ``ITER`` as it was six cycles before its placement, the
setting the scheduler carries with the job. The checker also keeps each
patch's timetable job end (reservation end plus ``WIND_DOWN``, cut by a
revocation and passed by a flush) and takes a request as entered once that end
and its own entry time (deadline minus ``DEADLINE_CYCLES`` plus
``FORM_ALLOWANCE``) have passed, as the scheduling chapter gives them. A
request waits from the cycle it is valid and not yet granted until its grant.
A job placed with extras or the pass must end its charge, ``WIND_DOWN`` and the pipeline
margin ``M = 8`` by its deadline, which is rule 2 as the scheduling chapter
states it.

The scheduler proofs assert lemmas that tie the unit's state to the checker's
(grant mask, pending flags, drain pipe, the distance from the stamp to each
reservation end, and an ended reservation that stays ended), because the
properties alone are not inductive.

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - the stamp is cleared by reset and counts up by one per cycle
     - the block's ``TIME`` counter does so
   * - ``ITER.guaranteed`` 1 to 2, ``ITER.maximum`` from ``guaranteed`` to 4,
       both taken in the reset cycle and held (``sched_wait``: guaranteed 1,
       maximum 1 to 2)
     - keeps the charge below 1,024 cycles with the pass (the checker's
       counts are 10 bits), software writes ``ITER`` only while no job is
       placed
   * - a request holds its deadline and window while valid, stays valid until
       granted and drops within 3 cycles of the grant
     - the window manager's request handshake
   * - a request that has dropped stays low for at least 3 cycles
       (``sched_wait``: 12 cycles)
     - a patch has one job outstanding, so its next request follows the
       commit of the last job, which takes at least the guaranteed iterations
   * - window length 1 or 2 (``sched_wait``: 1), ``flits`` equal to
       ``job_flits(W)`` (``sched_wait``: 1, the ``JOB_FLITS`` parameter)
     - the proof configuration's ``window_rounds``. The length only feeds the
       occupancy counts, which choose among eligible engines and never hold a
       job back, so ``sched_wait`` keeps them small
   * - a drain event only while the channel holds a flit of a placed job
     - the job channel delivers only what was sent
   * - ``sched_wait`` only: a request's deadline, when it rises, lies 0 to 40
       cycles after the stamp
     - a deadline is the arrival of the window's last round plus a constant,
       and the request follows that arrival
   * - ``sched_wait`` only: an engine reports ``idle`` low within 4 cycles of
       a placement, and reports ``stored`` for fewer than 4 cycles at a time
     - an engine takes its job packet as soon as it arrives, and a stored job
       waits only for a result that the frame port takes at once
   * - ``sched_wait`` only: an engine without a pending or stored job reports
       ``idle`` or ``ending`` once its reservation has opened
     - under the timetable a job has ended decoding when its engine opens
   * - ``P_PERIOD`` is zero for every patch, no start or end round arrives,
       and no patch is flushed
     - arrival prediction and flush are not covered by these proofs
   * - weights, ``P_OSD`` and otherwise the engine status are free
     - in ``sched_wait`` the deadline window leaves no room for an extra or
       the pass, so only ``sched_safety`` places jobs with them

The request gap and the deadline window are what bound the wait. With a gap
of 3 cycles a patch can hold both engines by itself, and the earlier scheduler
then kept the other patch waiting for more than 20 cycles in a counterexample.
With deadlines free, the earliest-deadline rule can pass over one patch for as
long as the others keep arriving with earlier deadlines.

The scheduler places the job that its pipeline chose several cycles earlier
only if the request is still valid with the same deadline, window and flits.
A request that drops and rises again with the same payload within that time
is placed with the extras computed for the earlier one. The request gap keeps
the proofs away from that case.

Both scheduler proofs leave out arrival prediction and flush. The wrapper
drives the scheduler's period, round-event, flush and halt inputs with zero, so
``P_PERIOD`` is zero for every patch, no prediction is ever live, and no
timetable entry is cleared or extra revoked for a halted patch. From the
scheduling chapter a prediction only narrows the extras that a placement may
reserve (its rule 4), and a flush or halt only clears a patch's entries and
cuts reservations, so neither should lengthen a wait. This is reasoning, not
a proof. A proof with them needs an environment that holds ``P_PERIOD`` per
patch, withdraws a halted patch's request and flushes only a halted patch,
with the checker's flush input driven by the same pulses, and it has not been
written.

Commit unit
-----------

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - a patch has one job outstanding, issued only when the decisions of its
       last job have been transferred, or after a flush, while the record of
       that job may still wait for the frame port
     - the window manager's job issue
   * - a job starts at the previous job's start plus its committed rounds,
       or anywhere after a final job or a flush
     - windows follow the committed rounds
   * - committed rounds 1 to 2, final flag free
     - the proof's commit depth
   * - results arrive whole, one packet at a time, in any order across
       patches, with gaps between flits, and are held while stalled
     - the result network's arbiter holds its grant from head to tail
   * - stray results carry an epoch 1 to 100 flushes old, or a patch index
       of 2 or more
     - stale epochs and malformed patch indices
   * - a fault or a flush request halts the patch, the flush pulse comes only
       while the commit unit holds no result of the patch, and advances its
       epoch
     - the register unit's flush rule
   * - the frame consumer and the window manager stall at most 2 cycles in a
       row
     - bounded response needs progress at both outputs
   * - decision payload is an 8-bit free value repeated, no observable masks
       are written, and the staged decision flit, the running observables and
       the mask words read are cut to free values
     - the payload does not steer the control

A result is live when, at its header, its patch index is in range, the patch
is not halted or being flushed, and its epoch is the patch's epoch. Every
live result must produce exactly one decision record and one decision
transfer with its patch, first round, rounds and final flag, within 8
cycles of its last flit. A stale result must produce neither, since a record
or transfer that no live result owes fails the proof. Decision records of a
patch must start at the previous record's first round plus its rounds,
unless the previous record was final or the patch was flushed since.

The reduced package makes a result packet 2 or 3 flits long. The cover run
``commit_order_cover`` reaches a second decision record of patch 0, after a
first record and a second job of the patch, at step 13 (``second_record_c``),
so depth 16 holds two jobs of one patch in sequence with a few cycles of
stalls and gaps around them. The response bound of 8 cycles lies above the
longest response that stalls of 2 cycles allow (about 6 cycles), and within
the depth. The wrapper can also hold the window manager ready in every cycle
(``WM_STALLS`` of 0), as its commit port is, and give jobs to patch 0 alone
(``FOCUS`` of 1). Neither made the steps past 16 much cheaper, and
``commit_order`` runs with both off.

Window manager and commit unit
------------------------------

``commit_once`` connects the real window manager, its sender and the commit
unit, and replaces the scheduler, the engines and the networks by the
environment below. The checker keeps the rounds that the window manager
accepts, with their round numbers and end flags, in a ring per patch of twice
as many slots as the window memory, and three heads into it: the next round that a decision transfer must start with, the
next round that a decision record must start with, and the tail. A flush
clears the tail and both heads, because the rounds stored before it are
dropped. The checker also counts the jobs of each patch from the job header to
the last flit of its decision transfer, and the decision records that the
jobs owe.

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - ``job_window_p``
     - a job packet's header starts at the oldest round not yet transferred
       back, has W rounds and commit depth C, or when an end round lies among
       the first W rounds, ends there with the final flag and commits all its
       rounds, and carries the patch's epoch
   * - ``transfer_rounds_p``
     - a decision transfer to the window manager starts at the oldest round
       not yet transferred, carries the patch's epoch, commits C rounds
       without an end round or ends at the first end round with the final
       flag, and commits only rounds that were accepted
   * - ``record_rounds_p``
     - the same rule for every decision record, against its own head
   * - ``job_single_p``
     - no job header for a patch while an earlier job of the patch has not
       been transferred back, unless the patch was flushed since
   * - ``transfer_single_p``
     - a decision transfer only for a patch with a job open
   * - ``record_single_p``
     - a decision record only for a patch with a job that has not yet been
       recorded

Together the properties give the rule of the interface chapter: every
accepted round of a patch is committed exactly once, in arrival order, by one
transfer and one record, unless a flush drops it first. A round that is never
committed is a matter of progress, which the response property checks in
simulation (below).

The harness asserts lemmas that tie the window manager's state to the
checker's ring. They are checked with the properties in every proof except
the cover runs, which turn them off (``LEMMAS`` of 0).

.. list-table::
   :header-rows: 1

   * - lemma
     - rule
   * - ``stored_l``
     - the window memory's count equals the rounds between the transfer head
       and the tail
   * - ``head_l``
     - the window memory's head is the slot of the transfer head
   * - ``overflow_l``
     - the checker never sees an overflow, which the round source excludes
   * - ``outstanding_l``
     - a patch with a job open has a job outstanding in the window manager
   * - ``end_l``, ``round_l``
     - every slot between the head and the tail holds the end flag and the
       round number that the ring holds

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - W is 2 or 3 and C is 1 to W - 1, per patch, taken in reset and held
     - the proof's size, and software changes ``P_CTRL`` only in ``ARMED``
   * - rounds of a patch count up by one from a free start, the first round
       after reset, a flush or an end round has ``start``, ``end`` is free
     - the ingress passes an experiment's rounds in order and a new
       experiment after an end round
   * - no round for a halted patch, and none while the patch holds 4 rounds
       that have not been transferred back
     - the ingress drops rounds of faulted and flushing patches, and an
       overflow is a fault of its own that the unit tests cover
   * - a fault or a flush request halts the patch, a fault from the window
       manager too, and the flush pulse comes only while no job packet of the
       patch is queued or partly sent and the commit unit holds no result of
       it
     - the register unit's flush rule
   * - a grant goes to a valid request and an engine with no job placed or
       loaded, at most one per cycle
     - the scheduler's grant rules, without its timetable
   * - an engine takes the packet addressed to it, runs it after any delay
       once its previous result has gone, and returns a result with the job's
       patch, epoch, first round, commit depth and final flag
     - the engine copies these fields from the job header
   * - results go to the commit unit whole, one at a time, with gaps, held
       while stalled, in any order across engines, and a result of an older
       epoch may also be dropped
     - the result network's arbiter, and a revoked or flushed job
   * - the job network and the frame consumer stall for one cycle at a time
       (``commit_once_prove`` and ``window_once_prove``: up to 999 cycles)
     - keeps traces short, and the unbounded proofs need no bound
   * - ``commit_once_prove`` only: a job or result stays on an engine, in the
       result network or in the commit unit for fewer than 16 flushes of its
       patch
     - an engine ends or drops a flushed patch's job within tens of cycles,
       and without this rule a stale result could meet its epoch again after
       32 flushes of the proof's 5-bit epoch
   * - the detector and history memories keep only the round field, every
       other bit reads as a free value, and the sender's syndrome, enable,
       history and tag buffers, the window manager's deadlines and the commit
       unit's staged decision flit and running observables are cut to free values
     - the data does not steer the control, and these bits make the model
       several times larger

``window_once_prove`` keeps the window manager and its sender and replaces
the engines, the result network and the commit unit by a model of what
``commit_order`` proves of the commit unit. An engine takes the packet
addressed to it, and at its last flit the job's patch, epoch, first round,
commit depth and final flag become owed to the patch. The model sends an owed
transfer whole, with gaps, after any delay while the patch is not halted, and
a flush drops the owed transfer of its patch. The flush pulse waits while a
transfer of the patch is being sent. Every other assumption is that of
``commit_once``, and the records are not checked.

Unbounded proof
~~~~~~~~~~~~~~~

``commit_once_prove`` and ``window_once_prove`` prove every property and
lemma of their wrapper for all reachable states, across any number of jobs,
final jobs, experiments and flushes. The properties alone are not inductive,
so the proofs add lemmas that follow a job from its request to its transfer
and record, and compare each copy of its fields with the window that the
checker derives from its ring (W rounds from the transfer head, or up to the
first end round among them). With these lemmas every assertion is
3-inductive. The lemmas on the window manager are in the harness
(``fbp_once_job_lemmas.svh``) and those on the commit side in each wrapper.

.. list-table::
   :header-rows: 1

   * - lemma
     - rule
   * - ``request_l``
     - a registered request belongs to a patch with no job outstanding, whose
       window is ready (W rounds held, or an end round among them), and has
       the length, commit depth and final flag of the checker's window
   * - ``job_l``
     - the same for the job settings that the window manager keeps while a
       job is outstanding
   * - ``stage_l`` (``window_once_prove``)
     - a patch with a job outstanding holds it in exactly one place (the
       grant queue, a stream of the sender, a stream's output register as
       last flit, or owed by the commit side), and a patch without holds it
       nowhere
   * - ``open_l`` (``window_once_prove``)
     - the checker's open job of a patch is the one whose header has gone out
   * - ``engine_l``
     - an engine is pending exactly while one packet for it is queued, being
       sent by its stream or waiting there as last flit
   * - ``queue_l``, ``sender_l``, ``stored_bound_l``
     - grant queue entries packed and in range, each stream's section, index
       and length in range and its captured rows those the reader has read
       for it, at most 4 rounds held
   * - ``gather_l``, ``capture_l``, ``rows_in_l``
     - the shared reader serves a stream that is sending, with that stream's
       patch, length and head, a captured row belongs to a sending stream, and
       a stream reaches its history section only once all its rows are in
   * - ``header_l``
     - before its header leaves, the packet has the job's length, commit
       depth, final flag, epoch and head, and the window's first round (in
       the memory's read register or already captured) is the ring's
   * - ``header_out_l``
     - a header in the output register passes ``job_window_p``
   * - ``out_l``, ``in_packet_l``
     - a stream's output register holds a last flit exactly when the stream
       is idle or has not started its header, and the checker's packet flag
       of that engine follows the stream
   * - ``loaded_l``
     - during a packet, the engine's copy of its header has the job's patch,
       epoch, first round, commit depth and final flag
   * - ``owed_l`` (``window_once_prove``)
     - an owed transfer has the same fields
   * - ``transfer_l``, ``transfer_packet_l``, ``transfer_fields_l``
     - a transfer in flight carries the job's fields and length, and the
       window manager's and the checker's view of it agree

``commit_once_prove`` replaces ``stage_l``, ``open_l``, ``owed_l`` and
``transfer_l`` by lemmas on the engines, the result network and the commit
unit.

.. list-table::
   :header-rows: 1

   * - lemma
     - rule
   * - ``stage_l``, ``open_l``
     - a live job (its epoch is the patch's) is counted on a loaded engine,
       as a result not yet sent, as a result whose header has not yet been
       taken, or in the commit unit until its transfer, and a halted patch
       may lose its job to a discarded result
   * - ``loaded_job_l``, ``result_job_l``, ``source_job_l``,
       ``commit_job_l``
     - each live copy has the first round, commit depth and final flag of
       the checker's window
   * - ``engine_slot_l``, ``source_l``
     - a loaded engine is not pending, its job's patch and commit depth are
       in range, and the result in the network is the engine's
   * - ``receive_l``, ``kept_l``, ``discard_l``
     - the commit unit's header stage is inside a packet exactly while the
       network is past its header, with its header and flit count, a kept
       result is live, and a discarded one is stale or of a halted patch
   * - ``decision_stage_l``
     - the decision stage holds a flit only of a kept result, its last flit
       exactly when the header stage has left the packet, and never a header
       that is also the last flit
   * - ``record_l``
     - a waiting decision record has its patch and rounds in range, and no
       kept result of its patch is in the header or decision stage
   * - ``records_l``, ``heads_l``, ``lag_l``
     - the records owed are the open job plus the waiting record, the record
       head trails the transfer head by the waiting record's rounds, and the
       waiting record matches the ring at the record head
   * - ``transfer_packet_l``, ``transfer_fields_l``
     - the transfer to the window manager is in progress exactly when the
       decision stage holds a flit past the header, or is empty inside a kept
       packet, and it carries the stored header's patch, rounds and final flag

The lemmas read the sender's state encoding as numbers, which must follow
any change of its enum, and the commit unit's stage flags by name. Like the pointer lemmas
they are in the proofs only and are not bound into simulation, while the
properties they support are (see Simulation).

Reach
~~~~~

Each wrapper covers these cases on patch 0. A bounded check that does not
reach a case proves nothing about it. The unbounded proof holds in every
reachable state, so its covers only show that the environment allows each
case. The table gives the first step at which a cover run reached each case.
``window_once_cover`` and ``commit_once_reach`` keep patch 1 idle and use
engine 0 alone (``FOCUS`` of 1). A trace found under these added assumptions
is also a trace of the full environment. Wherever the earlier runs without
them reached a case, they reached it at the same step and took several times
as long.

.. list-table::
   :header-rows: 1

   * - case on patch 0
     - cover
     - ``commit_once``
     - ``window_once_cover``
   * - first decision transfer
     - ``first_transfer_c``
     - 17
     - 15
   * - first transfer of a final job
     - ``first_final_c``
     - 17
     - 15
   * - header of the second job
     - ``second_job_c``
     - 24
     - 22
   * - second transfer
     - ``second_transfer_c``
     - 33
     - 29
   * - final job after a regular one
     - ``regular_then_final_c``
     - 33
     - 29
   * - transfer of a new experiment after a final job
     - ``after_final_c``
     - 33
     - 29
   * - transfer after a flush that dropped stored rounds
     - ``restart_c``
     - 36
     - 31
   * - header of the third job
     - ``third_job_c``
     - 40
     - 36
   * - third transfer
     - ``third_transfer_c``
     - not by 48
     - 43

``commit_once_cover`` enables the cases that ``commit_once`` reaches
(``COVERS`` of 7, the first three rows) and runs to the same depth, 30, so it
fails if a change moves a case past the depth. ``window_once_cover`` enables
every case and runs to depth 44, which checks steps 0 to 43. The other
entries of ``commit_once`` come from ``commit_once_reach`` of ``make
formal-extra``, which enables the first seven cases (``COVERS`` of 127) to
depth 45. On the streaming commit unit it reached all seven by step 36, in
172 s. On the earlier unit it had reached them at steps 21 to 44, and a run
to depth 48 did not reach the third job, in 875 s. A copy of it with every
case enabled (``COVERS`` of 511) and depth 48, run outside make on the
streaming unit, reached the header of the third job at step 40 and not the
third transfer, in 864 s.

Ordered-statistics elimination
------------------------------

``fbp_osd_eliminate_proof`` places the elimination of the ordered-statistics
pass at 4 candidates and 6 rows, the smallest sizes with rank-deficient and
inconsistent systems and more rows than columns, and checks it with
``fbp_osd_eliminate_check``. The checker keeps each row as last written and
the row count of the start. At the start it also runs its own elimination of
the counted rows, which takes the lowest unpivoted row as the pivot and runs
every column. By the algorithm chapter (Ordered-statistics pass) the solution
depends on neither choice, so the unit's must equal it. The span property
holds a free constant vector x, and a pass that ends without a solution must
then find no x that satisfies every counted row. In simulation the same
property compares the outcome with the reference.

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - ``solution_syndrome_p``
     - at a done with ``found_o``, the parity of every counted row's
       candidate bits AND the solution equals the row's syndrome bit
   * - ``solution_reference_p``
     - at a done with ``found_o``, the solution equals the reference's, which
       is 0 in every column without a pivot
   * - ``spanned_found_p``
     - a done reports ``found_o`` when x satisfies every counted row
   * - ``done_limit_p``
     - done at most ``OSD_CANDIDATES + OSD_ELIMINATION_LATENCY`` cycles (8)
       after the start, unless aborted first
   * - ``done_pass_p``
     - done only between a start and its done or abort

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - a valid write slot s carries a row below R whose index is s modulo
       ``OSD_WRITE_SLOTS``
     - the array is banked by slot, and the gathering places each row in its
       bank's slot
   * - no write from a start to its done or abort
     - the gathering has ended before the elimination starts
   * - a start only between passes, with every row below ``rows_i`` written
       since the previous start, and ``rows_i`` at most R and held through the
       pass
     - the gathering writes every row it counts and starts the elimination
       only without ``OSD_ROWS_OVER``
   * - no abort in a start cycle
     - the unit's chapter gives no order to a revoke and a start in one
       cycle
   * - ``array_enable_i`` high in every cycle
     - the proof's clock gate model passes the clock, because the proofs run
       on one clock

Rows of earlier writes and passes stay in the array, and rows above
``rows_i`` can be written, so stale rows are part of every check. The gate
model removes the gated edge, so the array is never seen frozen between
passes.

``osd_eliminate`` passes to depth 10 in 12 s of CPU, and
``osd_eliminate_control`` to depth 30 in 2 s (``make formal-one``, on a
loaded machine). Depth 10 holds the reset, the writes, the start and seven
cycles of the pass, which reaches every pass that stops early but not one of
the full 8 cycles. The cover run reaches a pass without a solution, which
runs every column, first at step 10. The data properties of a full-length
pass are therefore unchecked, and ``spanned_found_p`` is checked only on
passes that report a solution. Step 10 took more than 290 s of CPU with
``bmc3`` and more than 120 s with smtbmc and yices, and none of the three
data properties alone finished it within 60 s. The property-directed run
(``abc pdr``), on an earlier model that kept the gate's latch on both clock
phases, was undecided after 400 s.
``osd_eliminate_cover`` reaches all four cases by step 10 in 3 s of CPU.

Results
-------

On the release tree every proof of ``make formal`` passes. The 14 proofs took
343 s in one run alone with ``JOBS=4``, and 35 min 26 s at the low priority
beside the test step of ``make ci`` on a clean clone. After the change to
seven-beat slices, with the pipeline margin of rule 2 in the checker's
deadline check of extras, ``make formal-one.sched_safety`` passed to depth 30
in 475 s and ``make formal-one.sched_wait`` to depth 32 in 259 s, each run on
a machine loaded by other builds. The other proofs were not run again after
that change. The deadline check is exact: a copy of the checker with a margin
of 9 cycles failed ``extra_deadline_p`` at step 10 of ``sched_safety`` and in
seeds 1 and 3 of the scheduler's unit test.

.. list-table::
   :header-rows: 1

   * - proof
     - result
   * - ``sched_safety``
     - passes to depth 30
   * - ``sched_wait``
     - passes to depth 32 with a bound of 24 cycles
   * - ``commit_order``
     - passes to depth 16
   * - ``commit_order_cover``
     - reaches its case at step 13
   * - ``commit_once``
     - passes to depth 30
   * - ``commit_once_prove``
     - passes, unbounded (k-induction, base case and step of 3 cycles)
   * - ``window_once_prove``
     - passes, unbounded (k-induction, base case and step of 3 cycles)
   * - ``commit_once_cover``
     - reaches its three cases at steps 17, 17 and 24
   * - ``window_once_cover``
     - reaches every case, at the steps of the table of cases
   * - ``eb_channel``, ``eb_arbiter``, ``eb_arbiter_four``
     - pass, unbounded (abc pdr)
   * - ``eb_channel_cover``, ``eb_arbiter_cover``
     - reach their cases within depth 24

``make formal-extra`` runs the proofs in ``dv/formal/extra``, each for 15
minutes at most, outside CI. Its property-directed runs (abc pdr) give up
after that time, but the engine reports every property that it proves on the
way, and these are listed below. A property proved there holds in every
reachable state of the proof's environment, without the help of the
properties that remained open. The figures of these runs, and those of the
runs against mutated copies further below, come from the units as each
paragraph names them (the earlier or the pipelined scheduler, the earlier or
the streaming commit unit), and no run of them on the release tree is
recorded.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - properties proved unbounded
   * - ``sched_safety_prove``
     - undecided after 15 minutes
     - ``grant_request_p``, ``extra_headroom_p``, both ``occupancy_p``,
       ``granted_l``, ``pending_l``, ``drain_pipe_l``
   * - ``sched_wait_prove``
     - undecided after 15 minutes
     - ``granted_l``, ``pending_l``, ``drain_pipe_l``, neither ``wait_p``
   * - ``commit_once_reach``
     - passes, the first seven cases reached by step 36, in 172 s on the
       streaming commit unit (by step 44, in 397 s, on the earlier unit)
     - (cover run, see the table of cases)

The unbounded forms of ``sched_safety`` and ``sched_wait`` remain
undecided. The property-directed runs of the two exactly-once proofs, which
proved only the pointer lemmas and the single-job properties in 15 minutes,
were replaced by the k-induction of ``commit_once_prove`` and
``window_once_prove``. The k-induction of the scheduler proofs was not run
again, because the step failed before on states that the lemmas do not
exclude (below) and the lemmas are unchanged.

``sched_safety`` was proved by k-induction at depth 6 against the earlier
scheduler, once a lemma that an ended reservation stays ended was added. That
scheduler keeps an ended reservation ended until the next placement, and
without the lemma the induction step started from a state in which a
reservation had ended in the scheduler but not in the checker. Against the
pipelined scheduler the induction step fails on ``extra_deadline_p`` from a
state that the lemmas do not exclude, and the base case at depth 6 is
shorter than the seven stages before a first grant.

``sched_wait`` also held with a bound of 16 cycles to depth 40 against the
earlier scheduler. No bound was shown to be the least one against the
pipelined scheduler. Its k-induction at depth 32 (earlier scheduler) was
undecided, because the induction step starts from unreachable timetable
states. The earlier form of this proof found that a reservation that ended
more than 32,767 cycles ago read as not yet ended, because eligibility took
the sign of the 16-bit difference between the stamp and ``R_e``. The
scheduler now keeps an ended reservation ended until the next placement, and
its unit test idles for 40,000 cycles to show it. The entry time of a waiting
job had the same fault and is kept in the same way, and the unit test holds
every engine pending for 40,000 cycles to show it.

``commit_order`` passes to its depth. On the earlier commit unit, which took
one result at a time, it passed to depth 26 with the shipped package in 85 s.
On the streaming unit, with the reduced package, the check took 521 s to
reach step 21, and each further step 1.5 to 2 times the one before, because
overlapped results leave many more traces at each depth. Depth 16 holds the
case of ``commit_order_cover`` with room for stalls (see Commit unit).

``commit_once_prove`` holds for every reachable state, so the window
manager and the commit unit together commit every accepted round of a patch
exactly once and in arrival order, by one decision transfer and one decision
record, across any number of jobs, final jobs, new experiments and flushes,
with engines that return or drop results after any delay and outputs that
stall for up to 999 cycles. The rule that a stale result is gone within 16
flushes is the one assumption that the bounded ``commit_once`` does not make,
and it cannot bind within 30 cycles.
``window_once_prove`` gives the same for the window manager alone, against a
commit side that returns each job's legal transfer after any delay. Neither
proof covers progress, so a round that is never committed is checked only
in simulation (below).

The longer stalls found a fault of the checker. A bounded check of
``commit_once`` with stalls of up to 5 cycles and patch 1 idle failed
``record_rounds_p`` at step 24, when the checker's ring had as many slots as
the window memory. The record of a job left after its transfer, a new round
had already taken the slot of the record's first round, and the checker
compared the record with the new round. The record itself was right. With
the ring of twice the slots the same check passed to step 26 before it was
stopped, and both unbounded proofs pass with stalls of up to 999 cycles.

``window_once_cover`` reaches every case of the table, up to the third
transfer at step 43. ``commit_once`` passes to depth 30 and reaches the
first three cases. With the commit unit, the cover runs of
``commit_once_reach`` reached the next four by step 36 and the header of the
third job at step 40, and not the third transfer by step 48 (see Reach). The
third transfer is therefore shown reachable only through the window
manager's own wrapper. A bounded check of the later cases with the commit
unit does not fit in CI.

The reduced package (see above) and the cut deadlines brought the check of
``commit_once`` to depth 22 from 336 s to under a minute.

Each earlier proof was run against mutated copies of the RTL, and none
passed. A grant without the grant mask and extras granted while another
request waits gave counterexamples, a grant ignoring the pending flag and
occupancy updated without the drain pipe failed induction, and the commit
unit without its epoch check gave a counterexample at step 10.

``window_once_prove`` was run against six mutated copies of the window
manager and its sender, and failed its induction step on each. For five of
them the bounded check of the same wrapper without lemmas (depth 24, or 34
with patch 1 idle) then gave a counterexample on a property. A final job that commits
one round too few, and the window's first round captured from the second
slot, failed ``job_window_p`` at step 8. A request raised while a job is
outstanding failed ``job_single_p`` at step 16. An end round searched from
slot 0 instead of the head, and a head that skips one slot after a final job,
failed ``job_window_p`` at step 22. A flush that leaves the head where it was
failed ``head_l`` in the induction step, and its bounded check found no
counterexample to step 31 before it was stopped. The window memory stays
consistent from any head, so this copy is likely equivalent at the ports.
``commit_once_prove`` was run against two mutated copies of the streaming
commit unit, one that takes a result without its epoch check and one whose
record starts one round late, and failed its induction step on each (on
``kept_l``, ``transfer_rounds_p`` and ``transfer_single_p``, and on
``lag_l``). Their bounded checks were not run. The copies of the earlier unit
had also failed their induction step. The other
proofs added since were not run against mutants.

Run time
~~~~~~~~

In ``make ci`` the proofs run beside the test step at the low priority, so
they take mostly the cores that the tests leave idle. The step's length
depends on the CPU time of all proofs and, once the tests have ended, on the
longest one. ``make formal`` starts the proofs in the order of
``FORMAL_FIRST`` in the Makefile, the longest first, and reports the wall time
and the CPU time of each. A proof missing from that list starts after the
listed ones.

The bounded check of ``sched_safety`` runs as three tasks of one model, with
the same assumptions and depth. ``sched_safety_lemma0`` and
``sched_safety_lemma1`` check the lemmas of engines 0 and 1 (``g_lemma``), and
``sched_safety`` checks every other assertion: the checker's properties,
``granted_l`` and ``pending_l``. Each task removes the other tasks'
assertions with ``chformal`` after it has counted the lemmas it selects (four
per engine, eight in ``sched_safety``), and a count that differs stops the
task with an error, so a lemma that is renamed or added to an engine cannot
drop out of the check. Together the three tasks check every assertion to
depth 30, as the single task did. Split this way they also took less CPU time
in all than the single task. ``sched_safety`` rewrites its AIG with ``dc2``
before ``bmc3``, which keeps the function of every output. With it the task
took 76 s of CPU time (``make formal-one.sched_safety``), against 113 s
without it in ``make formal``.

The other long proofs are unchanged, because nothing tried on them was
faster. Each spends most of its time in its last steps. Run alone outside
make, the last ten steps of ``sched_safety`` and ``commit_once`` took about
85 % of their time, and ``window_once_cover`` spent more than half of its time in steps 37
to 43, looking for ``third_transfer_c`` alone. The models of the bounded checks
hold no memory as an array (the AIG is written with ``memory_map``, and the
SMT models of the cover tasks hold no array either), and every proof has one
clock, with its asynchronous resets turned into synchronous ones. The
following were tried and not kept, in runs of sby or ABC on the same files
and models outside make, on a machine loaded by other builds.

* ``bmc3`` with CaDiCaL (``-c``) took more than ten times as long for the
  first ten steps of ``sched_safety`` and ``commit_once``, and with Glucose
  (``-g``) ``commit_once`` took 67 s of CPU to depth 22 against 46 s.
* ``bmc3`` with no limit or a limit of 100,000 on its kept learned clauses
  (``-P``, 10,000 by default) took 113 s and 124 s of CPU to depth 24 of
  ``commit_once``, against 56 s and 81 s in two runs with the default. A
  limit of 3,000 took 81 s.
* smtbmc with yices in place of ``abc bmc3`` took 68 s of CPU to depth 18 of
  ``sched_safety`` against about 30 s, and reached step 18 of ``commit_once``
  after 81 s against 34 s. Bitwuzla was slower than yices.
* For ``window_once_cover``, smtbmc with Boolector and ``btor btormc`` reached
  the cases later than smtbmc with yices, and ``--stbv`` took 180 s of CPU
  against 156 s to 180 s without it.
* ``dc2`` before ``bmc3`` gave no consistent gain on ``commit_once`` (188 s of
  CPU against 189 s), on the lemma tasks of ``sched_safety`` or on
  ``sched_wait`` (148 s against 123 s and 136 s). Runs of one unchanged proof
  differed by more than that, for example 161 s and 224 s for
  ``commit_once``.
* The eight checker properties of ``commit_once`` alone, without its 81
  lemmas, needed 269 s to reach step 23, where all 89 assertions together
  needed 126 s, so that proof stays one task.
* ``sched_wait`` split like ``sched_safety`` took 48 s, 67 s and 37 s of CPU in
  the three parts of its check, more than the 141 s of the single check,
  so it stays one task.

The table gives each proof's time in ``make formal JOBS=2``, before and after
these changes, each run on a machine loaded by other builds. Both runs
started the longest proofs first. ``make ci`` was not run after these
changes.

.. list-table::
   :header-rows: 1

   * - proof
     - CPU before
     - wall before
     - CPU after
     - wall after
   * - ``sched_safety``
     - 367 s
     - 460 s
     - 85 s
     - 85 s
   * - ``sched_safety_lemma0``
     - (in ``sched_safety``)
     -
     - 103 s
     - 105 s
   * - ``sched_safety_lemma1``
     - (in ``sched_safety``)
     -
     - 123 s
     - 127 s
   * - ``commit_once``
     - 224 s
     - 298 s
     - 173 s
     - 176 s
   * - ``window_once_cover``
     - 180 s
     - 228 s
     - 161 s
     - 159 s
   * - ``sched_wait``
     - 159 s
     - 218 s
     - 150 s
     - 161 s
   * - ``commit_once_prove``
     - 50 s
     - 83 s
     - 38 s
     - 41 s
   * - ``commit_once_cover``
     - 50 s
     - 56 s
     - 43 s
     - 51 s
   * - ``eb_channel``
     - 32 s
     - 41 s
     - 28 s
     - 29 s
   * - ``window_once_prove``
     - 25 s
     - 34 s
     - 17 s
     - 20 s
   * - ``commit_order``
     - 17 s
     - 18 s
     - 9 s
     - 11 s
   * - ``commit_order_cover``
     - 3 s
     - 4 s
     - 3 s
     - 4 s
   * - ``eb_arbiter``
     - 1 s
     - 1 s
     - 1 s
     - 2 s
   * - ``eb_arbiter_cover``
     - 1 s
     - 1 s
     - 1 s
     - 1 s
   * - ``eb_arbiter_four``
     - 2 s
     - 2 s
     - 1 s
     - 2 s
   * - ``eb_channel_cover``
     - 1 s
     - 1 s
     - 0 s
     - 1 s
   * - all, two at a time
     - 1,112 s
     - 758 s
     - 936 s
     - 489 s

Simulation
----------

The checkers are bound into the design by the files in ``dv/tb/sva``, which the
top-level testbench lists, and the unit tests of ``fair_sched``,
``window_mgr`` and ``commit`` list the ones of their unit. The Tools guide
in ``tools/`` names the target that runs top-level tests with them under the
commercial simulator.

.. list-table::
   :header-rows: 1

   * - bind file
     - checker, bound into
     - settings
   * - ``fbp_sched_bind.sv``
     - ``fbp_fair_sched_check`` into ``fbp_fair_sched``
     - wait bound 16,384 cycles
   * - ``fbp_commit_bind.sv``
     - ``fbp_commit_check`` into ``fbp_commit``
     - response bound 4,096 cycles
   * - ``fbp_window_bind.sv``
     - ``fbp_commit_once_check`` into ``fbp_window_mgr``
     - job and transfer properties, one job open and one transfer per job, no
       records
   * - ``fbp_top_bind.sv``
     - ``fbp_commit_once_check`` into ``fbp_top``
     - every property, response bound 8,192 cycles

In simulation ``fbp_commit_once_check`` adds a response property that the
proof does not reach: while a patch holds a full window or an end round, or a
transfer or record is owed, and the patch is not halted, a transfer or record
of the patch must come within the response bound. The checker leaves a patch
alone from a round that overflowed its memory until its flush. A wait in
``fbp_fair_sched_check`` ends with the grant or when the request drops,
because the window manager withdraws the request of a halted patch. The
bounds in simulation are far above the proofs' because the shipped charges,
deadlines and loads are.

The unit tests of ``fair_sched``, ``window_mgr`` and ``commit`` run with
their checkers bound in, and every top-level run under Verilator with every
checker bound in. All of them passed in the CI run of the release tree. Under
the commercial simulator, the top-level tests named for it in the measured
results of the README pass with every checker bound in. Before the checker's
ring was doubled, a bound checker could fail ``record_rounds_a`` falsely when
the frame output held a record past its transfer while the patch's memory was
nearly full. No run is known to have hit this case.

The binds were shown to be active under the commercial simulator. With
``job_single_p`` inverted in a copy of the checker, ``one_patch`` failed on
``job_single_p`` and ``job_single_a`` of both checkers, the one bound into
``fbp_window_mgr`` and the one bound into ``fbp_top``, and exited 1. Earlier,
with the epoch check of ``job_window_p`` inverted, ``one_patch`` under that
simulator failed on ``job_window_p`` and ``job_window_a`` of the checker bound
into ``fbp_top``, and ``window_mgr`` failed on that property for every seed.
