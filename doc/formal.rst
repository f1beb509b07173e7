Formal proofs
=============

The scheduler, the commit unit and the window manager with the commit unit
are proved with SymbiYosys at small sizes, beside the proofs of the elastic
fabric. Each proof places the units in a wrapper (``fbp_fair_sched_proof``,
``fbp_commit_proof``, ``fbp_commit_once_proof``) that drives their inputs from
free signals under the environment assumptions below, and checks them with a
checker module (``fbp_fair_sched_check``, ``fbp_commit_check``,
``fbp_commit_once_check``) that watches the units' ports only. A checker
carries each property twice: as a clocked assertion of one expression, which
the proof reads, and as a concurrent SVA property under ```ifndef FORMAL``,
which the simulations run. Every proof resets the units in its first cycle and
leaves ``rst_ni`` free afterwards. ``make formal`` runs every ``.sby`` file in
``dv/formal``.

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
     - bounded model check, depth 30
     - grant only to a waiting request, only to a free engine, one sideband
       start per grant, extras within the headroom, no extras while another
       request has entered the timetable, extras within the deadline,
       occupancy equal to the flits in the channel plus the drain events in
       the pipe
   * - ``sched_wait``
     - 2 patches, 2 engines, reduced charges (see below)
     - bounded model check, depth 32
     - every waiting request is granted within 24 cycles
   * - ``commit_order``
     - 2 patches, commit depth 1 to 2
     - bounded model check, depth 26
     - records and decision transfers owed, their fields, round order,
       transfer length, bounded response
   * - ``commit_once``
     - window manager, its sender and the commit unit, 2 patches, 2 engines,
       W of 2 and 3, C of 1 and 2, reduced round payload (see below)
     - bounded model check, depth 22
     - every job packet, decision transfer and decision record of a patch
       covers the oldest uncommitted rounds in arrival order, with the window,
       commit depth and final flag that the interface chapter gives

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
       ``WIND_DOWN = 4``, ``MAX_EXTRA = 2``
   * - ``commit_once``
     - ``DETS_PER_ROUND = 32``, ``MECHS_PER_ROUND = 128``,
       ``HISTORY_ROUNDS = 2``, ``DET_SLOTS = 8``

The reduced charges make a job of one round with one guaranteed iteration and
one extra cost at most 18 cycles, so a wait of several reservations fits in
a bounded check. The reduced payload makes a job packet 6 flits and a result
packet 2 to 4 flits, and leaves the control of the window manager and the
commit unit as shipped.

Scheduler
---------

An engine is free when its reservation has ended and no job placed on it is
pending. The checker keeps the reservation in cycles since the placement and
compares it with the charge of the scheduling chapter,
``LOAD + (G + x) * L_max(W) + D + UNLOAD``, with ``x`` taken from the
sideband start, and cuts it to ``REVOKE_CYCLES`` from the revocation when the
sideband revokes the engine's job. A job is pending from its grant until the
engine reports ``idle`` low. The checker also keeps each patch's timetable job
end (reservation end plus ``WIND_DOWN``, cut by a revocation and passed by a
flush) and takes a request as entered once that end and its own entry time
(deadline minus ``DEADLINE_CYCLES`` plus ``FORM_ALLOWANCE``) have passed, as
the scheduling chapter gives them. A request waits from the cycle it is valid
and not yet granted until its grant.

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
     - keeps the charge below 256 cycles, software writes ``ITER`` only while
       no job is placed
   * - a request holds its deadline and window while valid, stays valid until
       granted and drops within 3 cycles of the grant
     - the window manager's request handshake
   * - a request that has dropped stays low for at least 3 cycles
       (``sched_wait``: 12 cycles)
     - a patch has one job outstanding, so its next request follows the
       commit of the last job, which takes at least the guaranteed iterations
   * - window length 1 or 2 (``sched_wait``: 1), ``flits`` equal to
       ``job_flits(W)``
     - the proof configuration's ``window_rounds``
   * - a drain event only while the channel holds a flit of a placed job
     - the job channel delivers only what was sent
   * - ``sched_wait`` only: a request's deadline, when it rises, lies 0 to 40
       cycles after the stamp
     - a deadline is the arrival of the window's last round plus a constant,
       and the request follows that arrival
   * - ``sched_wait`` only: an engine reports ``idle`` low within 4 cycles of
       a placement
     - an engine takes its job packet as soon as it arrives
   * - ``P_PERIOD`` is zero for every patch, and no patch is flushed
     - arrival prediction and flush are not covered by these proofs
   * - weights and otherwise the engine status are free
     -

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

Commit unit
-----------

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - a patch has one job outstanding, issued only when its last result has
       been delivered and its decisions transferred, or after a flush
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
       are written
     - the payload does not steer the control

A result is live when, at its header, its patch index is in range, the patch
is not halted or being flushed, and its epoch is the patch's epoch. Every
live result must produce exactly one decision record and one decision
transfer with its patch, first round, rounds and final flag, within 24
cycles of its last flit. A stale result must produce neither, since a record
or transfer that no live result owes fails the proof. Decision records of a
patch must start at the previous record's first round plus its rounds,
unless the previous record was final or the patch was flushed since.

Window manager and commit unit
------------------------------

``commit_once`` connects the real window manager, its sender and the commit
unit, and replaces the scheduler, the engines and the networks by the
environment below. The checker keeps the rounds that the window manager
accepts, with their round numbers and end flags, in a ring per patch and three
heads into it: the next round that a decision transfer must start with, the
next round that a decision record must start with, and the tail. A flush moves
both heads to the tail, because the rounds stored before it are dropped.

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

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - W is 2 or 3 and C is 1 to W - 1, per patch, taken in the reset cycle
       and held
     - the proof's size, and software changes ``P_CTRL`` only in ``ARMED``
   * - rounds of a patch count up by one from a free 5-bit start, the first
       round after reset, a flush or an end round has ``start``, ``end`` is
       free
     - the ingress passes an experiment's rounds in order and a new
       experiment after an end round
   * - no round for a halted patch, and none while the patch holds 8 rounds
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
       while stalled, in any order across engines; a result of an older epoch
       may also be dropped
     - the result network's arbiter, and a revoked or flushed job
   * - the job network and the frame consumer stall at most 2 cycles in a
       row
     - keeps traces short
   * - the detector and history memories keep only the round field, every
       other bit reads as a free value, and the sender's syndrome, enable,
       history and tag buffers and the commit unit's decision buffer are cut
       to free values
     - the data does not steer the control, and these bits make the model
       several times larger

The round numbers are a 5-bit count because they only identify rounds, and 5
bits exceed the 8 rounds that a patch can hold, so a skipped, repeated or
reordered round changes the number that the checker expects.

Results
-------

The scheduler proofs were run against the scheduler that places jobs from
their timetable entry, predicts arrivals and revokes extras.

.. list-table::
   :header-rows: 1

   * - proof
     - result
     - time, on a machine shared with other jobs
   * - ``sched_safety``
     - passes to depth 30, the unbounded form is undecided
     - 308 s
   * - ``sched_wait``
     - passes to depth 32 with a bound of 24 cycles, the unbounded form is
       undecided
     - 169 s
   * - ``commit_order``
     - passes to depth 26
     - 457 s
   * - ``commit_once``
     - passes to depth 22, which reaches the first transfer and record
     - 336 s

``sched_safety`` was proved by k-induction at depth 6 against the earlier
scheduler, once a lemma that an ended reservation stays ended was added. That
scheduler keeps an ended reservation ended until the next placement, and
without the lemma the induction step started from a state in which a
reservation had ended in the scheduler but not in the checker. Against the
pipelined scheduler the induction step fails on ``extra_deadline_p`` from a
state that the lemmas do not exclude, and the base case at depth 6 is
shorter than the seven stages before a first grant. The proof is therefore a
bounded model check, and its unbounded form is undecided.

``sched_wait`` also held with a bound of 16 cycles to depth 40 against the
earlier scheduler. No bound was shown to be the least one against the
pipelined scheduler. Its unbounded form (k-induction at depth 32, earlier
scheduler) is undecided, because the induction step starts from unreachable
timetable states. The earlier form of this proof found that a reservation
that ended more than 32,767 cycles ago read as not yet ended, because
eligibility took the sign of the 16-bit difference between the stamp and
``R_e``. The scheduler now keeps an ended reservation ended until the next
placement, and its unit test idles for 40,000 cycles to show it.

``commit_order`` passes to its depth. Depth 26 holds two jobs of one patch
in sequence when both commit one round and neither output stalls, so the
round order is checked on few traces. Each step past 26 cost minutes.

``commit_once`` passes to depth 22. A run that asserted that no decision
transfer or record appears failed at step 21, so this depth holds the first
job packets with their header checks and only the first decision transfer and
record of a patch. Order across several jobs of one patch, final jobs after
regular ones and jobs after a flush lie deeper and are checked in simulation
only (below). Each step past 22 costs minutes. The property-directed engine
(abc pdr) reached no result in 15 minutes, so the unbounded form is
undecided.

Each earlier proof was run against mutated copies of the RTL, and none
passed. A grant without the grant mask and extras granted while another
request waits gave counterexamples, a grant ignoring the pending flag and
occupancy updated without the drain pipe failed induction, and the commit
unit without its epoch check gave a counterexample at step 10. The proofs
added here were not run against mutants.

Simulation
----------

The checkers are bound into the design by the files in ``dv/tb/sva``, which the
top-level testbench lists, and the unit tests of ``fair_sched``,
``window_mgr`` and ``commit`` list the ones of their unit. ``tools/README.rst``
names the target that runs top-level tests with them under the commercial
simulator.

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
     - job and transfer properties, no records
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

The unit tests of ``fair_sched``, ``window_mgr`` and ``commit`` pass with
their checkers bound in (``make test-fair_sched``, ``make test-window_mgr``,
``make test-commit``, three seeds each). The top-level tests ``one_patch`` and
``final_flush`` pass with every checker bound in under the commercial
simulator. With the same epoch check inverted, ``one_patch`` under that
simulator failed on ``job_window_p`` and ``job_window_a`` of the checker bound
into ``fbp_top`` and exited 1, so the binds are active there. With the epoch check of ``job_window_p`` inverted in a copy of the
checker, ``window_mgr`` failed on that property for every seed (run before
the scheduler rework was merged). The top-level
tests ``one_patch`` and ``final_flush`` also pass with every checker bound in
under Verilator, built with the flags of ``make test-top`` for four engines.
