Formal proofs
=============

The scheduler and the commit unit are proved with SymbiYosys at small sizes,
beside the proofs of the elastic fabric. Each proof places the unit in a
wrapper (``fbp_fair_sched_proof``, ``fbp_commit_proof``) that drives its
inputs from free signals under the environment assumptions below, and checks
it with a checker module (``fbp_fair_sched_check``, ``fbp_commit_check``)
that watches the unit's ports only. A checker carries each property twice:
as a clocked assertion of one expression, which the proof reads, and as a
concurrent SVA property under ```ifndef FORMAL``, which a simulation
testbench runs. Every proof resets the unit in its first cycle and leaves
``rst_ni`` free afterwards. ``make formal`` runs every ``.sby`` file in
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
     - k-induction, depth 6, unbounded
     - grant only to a waiting request, only to a free engine, one sideband
       start per grant, extras within the headroom, no extras while another
       request waits, extras within the deadline, occupancy equal to the
       flits in the channel plus the drain events in the pipe
   * - ``sched_wait``
     - as ``sched_safety``
     - bounded model check, depth 40
     - a waiting request with no other request waiting and a free engine is
       granted within 3 cycles
   * - ``commit_order``
     - 2 patches, commit depth 1 to 2
     - bounded model check, depth 26
     - records and decision transfers owed, their fields, round order,
       transfer length, bounded response

An engine is free when its reservation has ended and no job placed on it is
pending. The checker keeps the reservation in cycles since the placement and
compares it with the charge of the scheduling chapter,
``LOAD + (G + x) * L_max(W) + D + UNLOAD``, with ``x`` taken from the
sideband start. A job is pending from its grant until the engine reports
``idle`` low.

The scheduler proofs assert lemmas that tie the unit's state to the checker's
(grant mask, pending flags, drain pipe, and the distance from the stamp to
each reservation end), because the properties alone are not inductive.

Scheduler environment
---------------------

.. list-table::
   :header-rows: 1

   * - assumption
     - reason
   * - the stamp is cleared by reset and counts up by one per cycle
     - the block's ``TIME`` counter does so
   * - ``ITER.guaranteed`` 1 to 2, ``ITER.maximum`` from ``guaranteed`` to 4,
       both constant
     - keeps the charge below 256 cycles, software writes ``ITER`` only while
       no job is placed
   * - a request holds its deadline and window while valid, stays valid until
       granted and drops within 3 cycles of the grant
     - the window manager's request handshake
   * - a request that has dropped stays low for at least 3 cycles
     - a patch has one job outstanding, so its next request follows the
       commit of the last job
   * - window length 1 or 2, ``flits`` equal to ``job_flits(W)``
     - the proof configuration's ``window_rounds``
   * - a drain event only while the channel holds a flit of a placed job
     - the job channel delivers only what was sent
   * - deadlines, weights and engine status are free
     -

The request gap matters. The scheduler's last stage checks that the request
of the patch it chose two cycles earlier is still valid, but it takes the
window, flits and extras from that earlier sample, so a request that drops
and rises again within two cycles is granted with the previous job's payload.

Commit environment
------------------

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

Results
-------

``sched_safety`` passes. ``sched_wait`` first failed: a reservation that
ended more than 32,767 cycles ago read as not yet ended, because eligibility
took the sign of the 16-bit difference between the stamp and ``R_e``, so an
engine that received no job for that long was ineligible for the next 32,768
cycles. The scheduler now keeps an ended reservation ended until the next
placement, and the scheduler's unit test idles for 40,000 cycles to show it.
With that change the property holds to depth 40 from reset. Its unbounded
form (k-induction at depths 6 and 20) stays undecided, because the induction
step reaches unreachable states of the timetable, so only the bounded result
is claimed.

``commit_order`` passes to its depth. Depth 26 holds two jobs of one patch
in sequence when both commit one round and neither output stalls, so the
round order is checked on few traces. Each step past 26 cost minutes.

Each proof was run against mutated copies of the RTL, and none passed. A
grant without the grant mask and extras granted while another request waits
gave counterexamples, a grant ignoring the pending flag and occupancy updated
without the drain pipe failed induction, and the commit unit without its
epoch check gave a counterexample at step 10.

Simulation
----------

Both checkers are plain modules whose ports are the unit's ports, so a
testbench instantiates one beside the unit, or binds it into the unit, with
``CFG`` passed through. ``fbp_fair_sched_check`` takes ``COUNT_W`` (14 covers
every charge of the shipped configuration) and ``WAIT_BOUND``, and assumes a
stamp that counts up by one per cycle. ``fbp_commit_check`` takes
``RESPONSE_BOUND``, which a testbench with long backpressure must raise.
