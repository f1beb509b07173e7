Scheduling
==========

The fair scheduler shares the engines among the patches so that every job
meets its deadline and no patch's noise or profile changes another patch's
decisions or timing. It dispatches from a timetable rather than from the
engines' actual progress. Each job is charged a fixed time when it is placed,
whatever it really uses, and every later decision is taken against those
charges.

Timetable
---------

Each engine ``e`` has a reservation end ``R_e`` in the timetable. When a job is
placed on engine ``e`` at cycle ``t``, ``R_e`` becomes ``t + charge(W, x, o)``,
where ``x`` is the number of extra iterations reserved for it and ``o`` is 1
when the ordered-statistics pass is reserved. The charge is the worst case for
the window length, so it never depends on the window's profile or on how the
job converges::

    L_max(W)        = max(7 W, D)
    X(W, x)         = x * L_max(W) + min(x, 3) * LEG_SWITCH
    charge(W, x, o) = LOAD + G * L_max(W) + X(W, x) + o * T_OSD(W) + D + UNLOAD

with ``G`` the guaranteed iterations (``ITER.guaranteed``), 7 the largest
number of beats of a round slice (``BEATS_PER_SLICE``), ``D = 17`` the
pipeline depth (``PIPE_DEPTH``) and ``LEG_SWITCH = 32`` the longest leg switch
(``LEG_SWITCH_CYCLES``). An image whose slices pack into fewer beats is
charged the same. ``L_max(8)`` is 56 cycles and ``L_max(5)`` is 35.
``X(W, x)`` is the time of the extras (see Extra iterations) and ``T_OSD(W)``
the time of the pass (``osd_time``, see Ordered-statistics pass). A job
without the pass is charged ``charge(W, x, 0)``, written ``charge(W, x)``
below. The fixed terms
follow from the packet sizes:

.. list-table::
   :header-rows: 1

   * - term
     - cycles
     - covers
   * - ``LOAD``
     - 35
     - dispatch (7) and a job packet of 28 flits, from the grant to the last
       flit at the engine (see Job load)
   * - ``UNLOAD``
     - 37
     - 18 decision rows and a result packet of 19 flits
   * - ``WIND_DOWN``
     - 67
     - three other engines' result packets of 19 flits and the commit of the
       record (10)
   * - ``LOAD_OVERLAP``
     - 35
     - the next job's load taken during the unload, the smaller of ``LOAD``
       and ``UNLOAD``

The package writes ``L_max`` from ``BEATS_PER_SLICE`` and ``PIPE_DEPTH`` and
these terms from the packet sizes, so they follow a change of either, and
gives the whole charge as ``charge(W, G, x, o)``. The timetable also records
when the guaranteed part of the job ends, ``t + LOAD + G * L_max(W) + D``, and
whether extras or the pass were reserved.

Each patch ``p`` has a job end ``E_p``, which is ``R_e + WIND_DOWN`` of the
patch's last placed job. A flush and reset clear ``E_p``.

Job entry
---------

A job enters the scheduler at its entry time::

    entry = max(s + FORM, E_p)

where ``s`` is the arrival stamp of the window's last round and
``FORM = 272`` cycles is the forming allowance, which covers the round packet
through the ingress (5 cycles), the detector former behind seven other
patches' rounds (260 cycles) and the window manager's request. A job whose
data is ready earlier is held until its entry time. The job must also have its
request raised by the window manager, which happens once its rounds are stored
and the patch's previous job has been committed. The timetable places both
events before the entry time, and the top level asserts this (see Isolation).

A job is waiting from its entry time until it is placed.

Deadlines and dispatch
----------------------

A job's deadline is the arrival stamp of its window's last round plus 2,400
cycles. Waiting jobs are dispatched earliest deadline first, with patch
round-robin between equal deadlines. At most one job is placed per cycle.

An engine opens ``LOAD_OVERLAP`` cycles before ``R_e``, because it receives the
next packet while it unloads the result before (``job_ready`` is high while no
packet is stored or decoded, and ``ending`` is high during the unload). The
engine never receives a packet while it decodes, so the charge overlaps only
the next load with the unload. An engine is eligible when it has opened, no
job is pending for it, it reports no stored job and it reports ``idle`` or
``ending``. A placed job is pending until the engine reports it
stored, or, when the engine was idle at the placement, until the engine leaves
idle. An engine reports ``stored`` from the start of a job until that job
begins decoding, which can be long after ``R_e`` when the result ahead of it is
held by the result network. An engine therefore holds at most one job besides
the one it decodes or unloads, and no start ever overwrites the budget of a job
that has not begun decoding.

Stamps are 16 bits wide, and the scheduler compares two of them by the sign of
their difference. An entry time that has passed is therefore remembered until
the job is placed, and a reservation end that has passed until the next
placement on its engine. A waiting job whose deadline has passed is marked
overdue until it is placed. Its deadline is taken as passed unless it lies 1
to 2,400 cycles (``DEADLINE_CYCLES``) ahead of the stamp, modulo 2^16, because
a request never names a deadline further ahead than that. An overdue job goes
ahead of every job that is not, and two overdue jobs keep the order they had
in the cycle in which the later of them fell due. Two jobs that fall due in
the same cycle with deadlines exactly 32,768 cycles apart go in patch index
order, because each deadline then reads as the earlier one. Jobs that are not
overdue lie less than 2,400 cycles apart, so the order is exact for a wait of
any length, as under a long hold of the frame port. The one exception is a job
whose request rises after its deadline has passed, which can follow a hold of
the frame port. It goes behind the jobs that were already overdue, even those
with a later deadline. An overdue job has no spare time under rule 2 below, so
it gets no extras and can revoke.

Among eligible engines the one with the lowest job-channel occupancy wins, and
the lowest index breaks a tie. A job that finds no eligible engine waits in the
scheduler, never behind a running job. Under the timetable every channel is
empty when its engine opens (see Isolation), so the occupancy decides only
when packets are held up. The scheduler's unit test (``make test-fair_sched``)
therefore opens the engines with unequal channels in nine directed rounds, in
which the occupancy decided 23, 22 and 19 of 36 grants on seeds 1 to 3.

An engine still decodes after it has opened only when its job was held up, as
after a long hold of the frame port, when a stored job begins decoding long
after its reservation. Such an engine takes no job until it unloads. A packet
for it would stay in the window manager's grant queue and hold the grants
behind it, so no packet is sent to an engine that cannot take it.

An engine that finishes early stays idle until ``R_e``. That idle time is the
price of isolation: whether patch A's job converges after 3 iterations or 12,
patch E is placed at the same cycle and gets the same extras.

Job load
--------

The window manager has one packet stream per engine and one reader shared by
the streams. The reader starts a job every ``max(W, 6)`` cycles, at most 8
cycles for the longest window (``GRANT_SPACING``). A job whose grant follows
the previous grant by at least that much has its first flit at its engine 8
cycles after the grant and its last flit 35 cycles after it, which is
``LOAD``. A grant that comes sooner waits for the reader and slips by 7 cycles
for each job ahead of it.

The scheduler takes no decision in the eight cycles after a placement (see
Pipeline), so grants are at least nine cycles apart and no packet waits for
the reader. The charge therefore has no queue term, and a packet of an
aligned wave loads as fast as a packet alone. The scheduler asserts the
spacing (``grant_spacing_a``), its bound checker checks it on every grant,
and the ``sched_safety`` proof covers it (``grant_spacing_p``). A settling
time shorter than ``GRANT_SPACING - 1`` cycles stops the simulation at its
start.

Occupancy
---------

The scheduler keeps one occupancy count per job channel. It rises by the
job's length in flits (``job_flits(W)``) when the job is assigned, and falls by
one for each flit that leaves the channel at the engine end. The drain events
return through a pipe as deep as the channel, and the count always equals the
flits in the channel plus the events in the pipe.

Extra iterations
----------------

Each patch has a credit counter, refilled by its weight (``P_WEIGHT``) when one
of its jobs is placed and capped at 32. A flush clears it. When a job of window length ``W`` is
placed at cycle ``t``, the scheduler reserves ``x`` extra iterations for it,
the largest value for which all of the following hold.

#. ``x`` is at most the patch's credit after the refill of this placement
   (the credit before it plus ``P_WEIGHT``, capped at 32) and at most
   ``ITER.maximum - ITER.guaranteed``.
#. ``t + charge(W, x) + WIND_DOWN + M <= deadline``, with the pipeline
   margin ``M = 8`` cycles.
#. No other job is waiting at ``t``.
#. ``t + charge(W, x) + M`` is no later than the first uncovered prediction
   (see Arrival prediction). For a regular job placed six or more cycles after
   its patch's end round left the ingress (see Ending patches), the limit is
   the earlier of that prediction and ``s_end + FORM - WIND_DOWN``, so that
   ``t + charge(W, x) + WIND_DOWN + M <= s_end + FORM`` and the job ends
   before its own final job enters. Without an uncovered prediction and
   without that end round this rule sets no limit.

The credit falls by ``x`` at placement. The engine is told ``x`` on its
sideband together with ``G`` and runs extra iterations only while its job has
not converged, up to ``G + x`` in all. Extra iterations follow the restart legs
of the profile. The guaranteed iterations never contain a leg switch, so the
guaranteed part of the charge needs no switch time. A job with extras can
switch legs before each of its first three extras, and a switch costs at most
``LEG_SWITCH = 32`` cycles on top of the iterations, so ``X(W, x)`` charges
``min(x, 3)`` switches whether or not the profile has restart legs. The
largest ``x`` of rules 2 and 4 is the largest whose ``X(W, x)`` fits the
spare time.

Ordered-statistics pass
-----------------------

A patch with ``P_OSD.enable`` set can have the ordered-statistics pass
reserved for its jobs. The pass is reserved at placement under the same four
rules as the extras, with the pass's time in the charge:

#. the patch's credit after the refill covers ``x`` plus the pass's credit
   ``ceil(T_OSD(W) / L_max(W))``, and ``x`` is at most ``P_OSD.extras`` and at
   most ``ITER.maximum - ITER.guaranteed``,
#. ``t + charge(W, x, 1) + WIND_DOWN + M <= deadline``,
#. no other job is waiting at ``t``,
#. ``t + charge(W, x, 1) + M`` is no later than the first uncovered
   prediction.

The placement reserves the pass when the rules hold for it with ``x = 0``, and
then takes the largest ``x`` for which they still hold. When the pass does not
fit with ``x = 0``, the reservation is extras alone, exactly as for a patch
with the pass off. The credit falls by ``x`` plus the pass's credit, so a
patch needs a weight of at least the pass's credit for its jobs to get the
pass at every placement. The engine is told ``o`` on its sideband (``osd``)
with ``x`` and the start's tag. The engine does not run the pass yet, so a job
with the pass leaves its engine idle for ``T_OSD(W)`` at the end of its
reservation, and its record is the one it would have without the pass.

A reserved pass is revoked as extras are. A job with the pass is a revocation
candidate once its guaranteed part has ended in the timetable, and a fault or
flush of its patch cuts its reservation as under Halted patches. The revoked
``R_e`` is the same as for extras, so the pass adds no case to the revocation
time.

``T_OSD(W)`` covers the count and rank passes over the bank rows, one
gathering pass of the window's beats, the row writes, at most ``M + 1``
elimination steps and the decision write. Its values and the pass's credit
for the window lengths are:

.. list-table::
   :header-rows: 1

   * - ``W``
     - ``L_max(W)``
     - ``T_OSD(W)``
     - credit
     - ``charge(W, 0)``
     - ``charge(W, 0, 1)``
   * - 2
     - 17
     - 272
     - 16
     - 293
     - 565
   * - 5
     - 35
     - 332
     - 10
     - 509
     - 841
   * - 8
     - 56
     - 388
     - 7
     - 761
     - 1,149

With windows spread evenly at full load, one job of ``W = 8`` enters every 300
cycles. When job ``J`` is placed at ``t``, the engines placed 300, 600 and 900
cycles before end their reservations by ``t + 849``, so the predictions up to
``t + 900`` are covered and the fourth, about 1,200 cycles after ``t``, is the
first that needs this engine. Rule 4 therefore admits the pass when
``charge(8, 0, 1) + M`` is at most 1,200 cycles. That is
``1,149 + 8 = 1,157`` cycles, which leaves 43 cycles, so the pass fits while
``T_OSD(8)`` is at most 431 cycles against the bound of 400. A patch with
``P_WEIGHT`` of 7 or more gets the pass on every job at that load, and no
extras beside it. The model's timetable test ``test_full_load_gets_the_pass``
(``make test-model``) runs that load on four engines and finds the pass
reserved on all 48 jobs. In an aligned wave jobs wait, so rule 3 refuses the
pass to every placement but the last of the second wave.

The scheduler's unit test (``make test-fair_sched``) places a job of a patch
with the pass at the edge of rules 2 and 4. With the room beyond
``charge(8, 0)`` at ``T_OSD(8) - 1`` it must get five extras and no pass, at
``T_OSD(8)`` the pass alone, and at ``T_OSD(8) + X(8, 1) - 1`` and
``T_OSD(8) + X(8, 1)`` the pass with no extra and with one. A halt of the
patch after the guaranteed part must then revoke what was reserved.

Arrival prediction
------------------

Each patch has at most one prediction ``pi_p``, the time at which its next job
is expected to enter. Rule 4 counts the predictions so that extras reserved
now never hold an engine that such a job needs. A prediction is made when a
regular job is placed and when a start or end round leaves the ingress.

When a regular job of patch ``p`` is placed, the patch's next job is predicted
at::

    pi_p = max(s + C_p * P_p + FORM, E_p)

with ``s`` the stamp of the placed window's last round, ``C_p`` the committed
rounds (``P_CTRL.C``) and ``P_p`` the round period (``P_PERIOD``). A final
job, a patch with ``P_PERIOD`` zero, and a patch whose ``C_p * P_p`` is 32,496
cycles or more leave no regular prediction. The last limit keeps
``s + C_p * P_p + FORM`` within half the stamp range of ``s``, so that a
prediction still ahead never reads as passed.

The first job of an experiment is predicted from its start round. When a
round with ``start`` of a patch that is not halted leaves the ingress for the
detector former, with stamp ``s0``, the first job is predicted at::

    pi_p = max(s0 + (W_p - 1) * P_p + FORM, E_p)

with ``W_p`` the window length (``P_CTRL.W``). ``P_PERIOD`` zero and a
``(W_p - 1) * P_p`` of 32,496 cycles or more leave no first-job prediction,
for the same reason as above. A start round that arrives while the patch is
ending keeps the final job's prediction in place. Its stamp is held, and the
placement of the final job predicts the new experiment's first job from it as
above, with the ``E_p`` of that placement.

Final jobs are predicted from the end-of-experiment round. When that round
leaves the ingress, with stamp ``s_end``, the patch is ending and its next job
is predicted at::

    pi_p = max(min(r_p, s_end + FORM), E_p)

where ``r_p`` is the round part of a regular or first-job prediction, which
is kept when it is earlier (a passed one always is), because the next job can
still be a regular one. A regular job of the patch placed in the cycle in
which the end round leaves the ingress counts as placed before the round, so
``r_p`` is then the round part of that placement's own prediction. Every
later regular placement of an ending patch predicts its next job the same way, whatever ``P_PERIOD`` is, so the prediction follows
``E_p`` up to the final job. The placement of the final job, a flush and a
halt end the ending state. A round that carries both ``start`` and ``end`` is
an experiment of one round, and only its final job is predicted. The
prediction of a start or end round is live two cycles after the round leaves
the ingress, which is within ``FORM`` of its stamp. Extras reserved after that
never hold an engine the job needs, and extras reserved before it are revoked
if they must be.

A prediction stays live until the patch's next job is placed, or until the
patch halts or is flushed (see Halted patches). A revocation that cuts ``E_p``
moves ``pi_p`` with it. When a round comes late, ``pi_p`` passes before the
job enters. A passed prediction is taken as lying at the placement cycle, the
earliest time that the pipeline takes as live, and it is marked as passed, so
that it is not read as lying ahead again after half the stamp range. While a
patch's round is late, no engine that its job could need is therefore
reserved beyond guaranteed work. A patch that stops sending rounds in the
middle of an experiment keeps its passed prediction until it is flushed,
ended or halted, and in that time it can refuse the extras and the pass of
other patches' jobs. That is the price of the deadline.

Rule 4 considers the live predictions. They are ranked by time, ties by patch
index, the earliest with rank 1, so the passed predictions take the first
ranks. A passed prediction is taken as lying at the placement cycle ``t``. A prediction of rank ``k`` at time ``pi`` is covered when at least
``k`` engines other than the one being assigned have ``R_e <= pi``. Every
eligible engine has ``R_e <= pi``, so with ``n(pi)`` the number of engines
whose reservation ends by ``pi``, the prediction is uncovered when
``k >= n(pi)``. An uncovered prediction needs the engine being assigned, so
the job placed now may reserve extras only up to that time, and an uncovered
passed prediction leaves it no extras and no pass. The prediction of a patch
whose job has entered, passed or not, takes no rank and sets no limit,
because that job is either the one being placed or refuses the extras under
rule 3. Only the final job's entry from the patch's own end round limits its
own regular job (rule 4), and every other prediction of the placed patch
sets no limit to it.

Before its first start round after reset, enable or flush, a patch has no
prediction, and at the load where the deadline is promised it needs none. A
reservation placed at ``t`` ends by ``t + 2,046`` cycles at most, because
rule 2 with ``t`` at least ``s + FORM + 7`` gives
``R_e <= s + 2,400 - WIND_DOWN - M``. The first job enters no earlier than
``s0 + (W - 1) * P + FORM``, which is 2,672 cycles or more after ``s0`` once
every job commits at least four rounds (``W >= 5``) at one round per 600
cycles. Every extra reserved before the start round (``t < s0``) has
therefore ended when the first job enters. So has one placed before the first
job's prediction reaches the placements, at most ``FORM + 9`` cycles after
``s0``, because it ends by ``s0 + 2,327``.

Revocation
----------

A job that finds no eligible engine early enough to meet its deadline revokes
the reserved extras of a running job. Rule 4 makes sure that a job whose
prediction was live before the extras were reserved never needs it, a late
job included, because its passed prediction stays live. The revoking job is
therefore a final job whose end round left the ingress after the extras were
reserved, a job whose rounds come faster than its patch's ``P_PERIOD``, or,
at a load above the one where the deadline is promised, the first job of an
experiment.

A waiting job is urgent when its spare time,
``deadline - t - charge(W, 0) - WIND_DOWN - M``, is at most ``REVOKE + M``,
with ``REVOKE = D + UNLOAD = 54`` cycles. An engine ends soon when its
``R_e`` ends by ``t + REVOKE`` and it is not held (see Held engines). An engine
is a candidate when its job has reserved extras or the pass, the guaranteed
part of that job has ended in the timetable, and ``R_e > t + REVOKE``.

The waiting job chosen for dispatch makes a revocation decision at cycle ``t``
when it is urgent, no engine is eligible and some engine is a candidate. Let
``U`` be the number of waiting jobs that are urgent at ``t`` or fall urgent
within the next 32 cycles (``JOINT_WINDOW``), and ``S`` the number of engines
that end soon. When ``U > S``, the decision revokes the ``U - S`` candidates
with the latest ``R_e`` (all candidates if there are fewer), which are the
jobs with the most reserved cycles left, and the lowest index breaks a tie.
Unpredicted jobs whose deadlines lie close together therefore get all their
engines in one decision, rather than one settling time and one placement
apart. Each revoked ``R_e`` is cut to ``t + REVOKE``, ``E_p`` of its patch to
``t + REVOKE + WIND_DOWN``, and a ``revoke`` pulse is on each revoked
engine's sideband in the next cycle. The patches' credits are not returned.
A revoked engine opens ``REVOKE - LOAD_OVERLAP`` cycles after the decision.

The engine ends a revoked job at once if it has completed at least ``G``
iterations, and otherwise when iteration ``G`` completes, so guaranteed
iterations are never revoked. The result carries the decision of the last
completed iteration, the number of iterations completed, ``converged`` clear
and ``revoked`` set, and the record reports that iteration count with
``failed`` set. With a ready result port, the last result flit of a revoked
job with ``C`` committed rounds is offered ``3 + result_flits(C)`` cycles after
the revocation (22 cycles at ``C = 8``), within the cut reservation.

Job tags
~~~~~~~~

Each engine has a job tag of one bit, which reset clears. Every ``start``
carries the complement of the engine's previous tag, and every ``revoke`` and
``grant_extra`` carries the tag of the engine's latest start. That job is the
one whose reservation the timetable holds, whether it is decoding or still
stored behind the job ahead of it. The engine applies the pulse to the job
with that tag and drops it when that job has already stopped, so a revocation
never reaches the job before or after the one it was meant for. One bit is
enough because an engine holds at most two jobs, one decoding or unloading and
one stored.

Halted patches
~~~~~~~~~~~~~~

A patch is halted (``patch_halt``) from the cycle in which it enters
``FAULTED`` or ``FLUSHING`` until its flush ends. A halted patch raises no
request, and the result of its job on an engine is discarded, so the job's
reserved extras and pass are revoked through the same path as above. This holds for a
flush as well as for a fault.

An engine is a halted candidate when its job belongs to a halted patch, has
reserved extras or the pass and ``R_e > t + REVOKE``. The candidate flags are registered
one cycle after the halt rises. The revocation of a halted candidate takes
precedence over a placement and over a revocation for a waiting job, so it is
made in the first settled cycle after the flags are registered. That is 1 to 9
cycles after ``patch_halt`` rises, and the ``revoke`` pulse is on the sideband
one cycle later (2 to 10 cycles after the halt). A placement or revocation that
falls due in that cycle waits for the settling time that follows. With more
than one halted candidate the lowest engine index goes first and the next
follows after the settling time.

The guaranteed iterations still run to their end, so ``R_e`` is cut to
``max(t + REVOKE, g_e + UNLOAD)``, where ``g_e`` is the recorded end of the
guaranteed part, and ``E_p`` follows as for any revocation. A job without
reserved extras or pass, or one whose reservation ends within ``REVOKE + 1`` cycles,
keeps its reservation, because the engine would end it at about the same
time.

The halted patch's prediction and a held start round are dropped in the cycle
after ``patch_halt`` rises, and no new prediction is made until the patch's
next start round or placement after the flush. Stage 1 reads the predictions
seven cycles ahead of the placement, so the dropped prediction still limits
the extras of placements made up to 7 cycles after the halt rises, and of none
later.

Ending patches
~~~~~~~~~~~~~~

A patch's final job enters at its own ``E_p``, so extras reserved by the
patch's last regular job can hold back its own final job. When the patch's
end round leaves the ingress (stamp ``s_end``) while the patch's last placed
job holds reserved extras or a reserved pass and its ``E_p`` lies after
``s_end + FORM``, those extras and the pass are revoked as a halted patch's
are. The condition is a level: an engine is such a candidate while its job is
the last placed job of an ending patch whose ``E_p`` lies after
``s_end + FORM``, has reserved extras or the pass, and ``R_e > t + REVOKE``.

The decision takes the halted patch's path. The candidate flags are registered
in the cycle after the end round leaves the ingress, the revocation takes
precedence over a placement and over a waiting job's revocation, and it is
made in the first settled cycle, 1 to 9 cycles after the round. ``R_e`` is cut
to ``max(t + REVOKE, g_e + UNLOAD)``, and a reservation that ends within
``REVOKE + 1`` cycles is kept. ``E_p`` follows the cut, and the final job's
prediction follows ``E_p``. The patch's credit is not returned.

An experiment can start and end while its patch is still ending, as a start
round followed by an end round or as one round that carries both flags. Its
end round leaves the final job's prediction in place and replaces the stored
end round at once, so the cut and the limit of rule 4 work from the new round
from then on. The patch stays ending when the final job is placed, and that
placement predicts the next job at ``max(min(r_p, s_end + FORM), E_p)``, with
``s_end`` the new round's stamp, ``r_p`` the first-job round part of the held
start round (none when the round carries both flags or the start round made no
prediction) and ``E_p`` that of the placement. The final job just placed is
then the patch's last placed job, so its extras and pass are revoked under the
level condition above when its ``E_p`` lies after the new ``s_end + FORM``.

The end round sets its patch's ending state in the cycle after it leaves the
ingress, and stage 3 reads that state five cycles before a placement, which
gives the six cycles of rule 4. The final job's prediction reaches the
placements three cycles later, because stage 1 reads it seven cycles before a
placement, so the limit never applies later than the prediction. A regular job
placed in the five cycles before the limit applies reserves extras as if its
patch were not ending. When its ``E_p`` then lies after ``s_end + FORM``, the
job is a candidate of the level condition above, and its extras and pass are
revoked in the first settled cycle after its placement, nine cycles later, or
one settling time later for each halted or ending candidate that goes first.
Its guaranteed part has not ended by then, so the engine runs none of the
revoked extras. With the limit and this revocation together, no extra or pass
of an ending patch's own regular job holds back its final job.

The scheduler's unit test (``make test-fair_sched``) sends the end round while
the patch's own job holds extras within and after the guaranteed part, with
``E_p`` at ``s_end + FORM`` and one cycle after it, with the pass alone, and
with ``R_e`` ``REVOKE`` and ``REVOKE + 1`` cycles after the decision. It
places a regular job after its end round at the edges of the sixth extra and
of the pass, and places one 4 to 10 cycles after the round leaves the ingress,
with room for five extras before the final job's entry. On seeds 1 to 3 five
of the seven rounds revoked, each decided in the cycle after the round, and
the placements at the edges got 5, 6 and 10 extras and the pass. The
placements 4 and 5 cycles after the round got all 30 extras of their credit,
revoked in the decision nine cycles after the placement, and those 6 to 10
cycles after it got five extras and kept them. The model's test
``test_end_round_limits_from_six_cycles_after_the_ingress``
(``make test-model``) checks the same seven cycles.

The unit test also places a regular job whose own prediction has passed, with
its end round a cycle before, in the same cycle and a cycle after the
placement. The round is stamped as the ingress does, so late that
``s_end + FORM`` lies between ``E_p`` and ``r_p``, and later than ``r_p``, and
the scheduler's prediction is compared with the formula above. The test then
plays an experiment within an ending patch as a start round and an end round,
with the start round's part later and earlier than the end round's, and as
one round with both flags. In each the final job took 30 extras, the prediction after its
placement was the formula's, and its extras were revoked in the first settled
cycle after the placement, on seeds 1 to 3.

Held engines
~~~~~~~~~~~~

An engine is held when its job is still pending or reported ``stored`` after
``R_e``. That happens only when the timetable does not hold, as when a result
is held by the result network. A held engine neither ends soon in the
revocation test nor covers a prediction in rule 4, because it cannot take the
job in time. An engine whose fresh job is stored or pending while ``R_e`` lies
ahead is not held, so under the timetable no decision depends on the flag.

Isolation
---------

Every decision of the scheduler (entry, placement order, engine, reserved
extras, prediction and revocation) is computed from these inputs only: round
arrival stamps through the requests' deadlines and the start and end rounds,
the register settings (``ITER``, ``P_WEIGHT``, ``P_OSD``, ``P_CTRL.W`` and
``C``, ``P_PERIOD``, flush), the halt of a faulted or flushing patch, the
stamp counter, and the timetable. The timetable (``R_e``, the guaranteed ends,
the reserved extras, ``E_p``, the predictions and the credits) changes only at
placements and revocations, which are themselves such decisions, and at start
and end rounds. By induction over the cycles, the sequence of decisions is a
function of the stamps and registers alone.

Five signals of actual progress reach the scheduler: a raised request, the
pending flags, the engines' ``stored`` flags, their ``idle`` and ``ending``
flags, and the job-channel occupancies. The start and end rounds arrive as
they leave the ingress, which depends on the rounds of every patch and on
nothing an engine does. None of the progress signals changes a decision while
the timetable holds:

* A job's rounds are stored before ``s + FORM``, and its patch's previous job is
  committed before ``E_p``, so the request is raised before the entry time.
* An engine's previous job has ended decoding by ``R_e - UNLOAD`` and its
  packet was taken long before, so the engine is unloading or idle, has no
  pending or stored job and an empty channel when it opens. No packet waits
  for the reader, because grants are at least nine cycles apart. The
  occupancy choice then always falls to the lowest eligible index, and no
  engine is held.

The timetable holds while the frame port takes every record as it is offered
and the rounds of each patch arrive at least ``FORM`` cycles apart. The
forming allowance covers a round behind at most one round of each other patch
in the detector former, which that spacing gives. The interface allows a
patch's rounds closer together, and such rounds queue in the former, so a
round can reach the window manager after ``s + FORM``. If records are held up,
a commit can come after ``E_p``. In both cases the patch is placed when its
request rises. Its job still counts as waiting from its entry time, but the
placements that follow can shift, so isolation is only promised under that
input. The records stay exact, and only their latency grows (see Loads above
the budget).

The top level asserts what the design guarantees under any input:

* A round reaches the window manager within ``FORM - 2`` cycles of its stamp
  when no round of its own patch and at most one round of each other patch
  reached the window manager between its stamp and its own arrival
  (``round_within_forming_a``). A round formed late moves only the rise of its
  job's request, and the job's ``E_p`` is set from its own placement, so the
  late round needs no allowance in the next check.
* No patch still has a job outstanding after ``E_p``, unless the patch is
  halted or the frame port held a record in the last
  ``UNLOAD + 2 WIND_DOWN - LOAD`` cycles plus the build's longest charge,
  2,501 cycles in the shipped configuration (``commit_by_job_end_a``). A held
  record delays at most the job stored behind each engine's held result. That
  result unloads within ``UNLOAD + WIND_DOWN`` of the end of the hold, and the
  stored job then commits within the longest charge less its load, and
  ``WIND_DOWN``. The longest charge is that of the largest window with the
  pass and 32 iterations, three of them extras with a leg switch each
  (``charge(8, 29, 3, 1)``).

The testbench's load checker holds every job packet to ``LOAD`` from its grant
(see Job load), whatever the frame port does, because the scheduler grants
only an engine that holds no stored or decoding job and no record passes the
job network.

A noisy patch, a patch that swaps its profile and a patch that converges early
therefore change only their own records and the time their own results take
through the result network. Revocation is the one case where one patch shortens
another patch's job, and then only by reserved extras or a reserved pass.

Pipeline
--------

The choice is spread over seven registered stages so that no stage holds more
than one 17-bit addition or comparison.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - entry and urgent flags, pairwise deadline order of the requests, engine
       end flags, live and passed predictions, their pairwise order, the
       engines that cover each and those that end by the placement cycle
   * - 2
     - earliest-deadline choice from the order matrix, uncovered predictions
       and whether a passed one is uncovered, revocation candidates, ``U - S``
       and the candidates to revoke
   * - 3
     - spare time of the chosen job under rule 2, the first uncovered
       prediction or the end round's limit of an ending patch's regular job,
       whichever is earlier, the patch's ``P_OSD``
   * - 4
     - spare time under rule 4 (none under an uncovered passed prediction),
       refilled credit
   * - 5
     - fits of ``X(W, x)`` and of ``X(W, x) + T_OSD(W)`` against both spare
       times, credit and headroom masks with and without the pass
   * - 6
     - ``o`` from the pass's fit at ``x = 0``, then ``x`` from the thermometer
       of allowed counts that goes with ``o``
   * - 7
     - reservation ends, job ends and guaranteed end of a placement in the next
       cycle, the prediction of the chosen job, the comparison of its request

The placement or revocation is decided in the cycle after stage 7, from the
registered stages and the engines' eligibility in that cycle. Stage 7 adds the
charges to the stamp of that cycle and compares the chosen job's request with
its payload one cycle ahead, so the decision only selects between registered
values. A request must therefore keep its payload while it is raised, which
the scheduler asserts. The flags of stage 1 are therefore seven cycles old, so
a job is placed no earlier than seven cycles after its entry, and the choice
among waiting jobs is made from the jobs that had entered seven cycles before.
Rule 3 looks at the jobs that had entered one cycle before the placement.
Stage 1 takes a prediction as lying ahead only when it lies more than seven
cycles after its stamp, so that it still lies in the future in the placement
cycle. It takes any other prediction as passed, lying at the placement cycle,
and counts the engines that end by its stamp plus seven as covering it. The
spare times of stages 3 and 4 are corrected for their age, so rules 2 and 4
hold exactly as written for the placement cycle ``t``, and so do the
revocation conditions. The products ``G * L_max(W)``, ``C_p * P_p`` and ``(W_p
- 1) * P_p`` come from registers of their own, recomputed every cycle from the
register settings. The last takes two more registers, one for ``W_p - 1`` and
one for its sum with ``FORM``, so a write of ``P_CTRL.W`` or ``P_PERIOD``
reaches the first-job prediction up to three cycles later.

``ITER.guaranteed`` and ``ITER.maximum`` are registered once for each job and
travel with it from stage 3, so its rule-2 and rule-4 spare times, its
headroom, its charge and the ``G`` sent to the engine all use the same
settings. A write to ``ITER`` therefore applies to the jobs placed six or more
cycles after it, and a job placed earlier is charged and started with the
settings before the write. ``P_OSD`` is read in stage 3 and
travels with the job in the same way, so a write never changes a job that is
already placed.

After every placement and every revocation no decision is taken in the eight
cycles that follow, so every stage works from the new timetable. Placements
are therefore at least nine cycles apart.

Structure
---------

The scheduler is split into three submodules below ``fbp_fair_sched``, which
keeps the placement decision, the settling counter and the engines' sideband
registers.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``fbp_fair_sched_order``
     - stages 1 and 2
   * - ``fbp_fair_sched_choice``
     - stages 3 to 7, the products ``G * L_max(W)``, ``C_p * P_p`` and
       ``(W_p - 1) * P_p``
   * - ``fbp_fair_sched_timetable``
     - ``R_e``, guaranteed ends, reserved extras, pending flags, occupancies
       and the drain pipes of the engines, ``E_p``, predictions and their
       passed flags, ending states, held start and end rounds, credits and the
       round-robin pointer of the patches, eligibility and the
       engine choice, and the candidates of a halted or ending patch's
       revocation

In simulation ``fbp_fair_sched_order`` asserts that its order matrix is a
strict order over the requests it was taken from (irreflexive, antisymmetric
and transitive), that the order with the round-robin rank between equal
deadlines is total and transitive, and that stage 2 picks exactly the one
entered request that no other entered request goes ahead of.

Budget
------

.. list-table::
   :header-rows: 1

   * - step, worst case of the shipped configuration
     - cycles
   * - last round's packet through the ingress
     - 5
   * - detector former, behind seven other patches' rounds
     - 260
   * - held to the forming allowance (``FORM``)
     - 272 from the stamp
   * - dispatch and job packet of 28 flits (``LOAD``)
     - 35
   * - 12 iterations of 56 beats and the pipeline drain (``12 L_max(8) + D``)
     - 689
   * - unload of up to 18 rows and a result packet of up to 19 flits (``UNLOAD``)
     - 37
   * - next job's load during the unload (``LOAD_OVERLAP``)
     - -35
   * - wait behind three result packets, commit and record (``WIND_DOWN``)
     - 67

A regular job of W = 8 is charged ``35 + 12 * 56 + 17 + 37 = 761`` cycles.
When all eight patches finish a window in the same round, every job enters 272
cycles after the stamp and the first four are placed 279, 288, 297 and 306
cycles after it, so their reservations end at 1,040, 1,049, 1,058 and 1,067
cycles. The second wave is placed as those engines open, 35 cycles earlier, at
1,005, 1,014, 1,023 and 1,032 cycles. Its job ends come by 1,860 cycles, which
leaves 540 cycles under the deadline.

Aligned final flush
~~~~~~~~~~~~~~~~~~~

The harder case ends every experiment one round after such a window. Each
patch then needs a final job of five rounds after its regular job, with a
deadline 3,000 cycles after the aligned round (its own last round arrives 600
cycles later). Every engine therefore runs two regular jobs and two final
jobs. A final job of five rounds is charged ``35 + 12 * 35 + 17 + 37 = 509``
cycles and never gets extras while other jobs wait. The end rounds leave the
ingress from 605 cycles on, so every final job is predicted before the second
wave is placed and the second wave gets no extras. A final job enters at its
patch's ``E_p``, 1,107 cycles or later, while every engine is busy. The first
wave's final jobs are placed as the second wave's engines open (1,731 to 1,758
cycles) and the second wave's final jobs as those engines open (2,205 to 2,232
cycles).

The last final record of the case, with ``G = 12``, comes by the following
sum.

.. list-table::
   :header-rows: 1

   * - term
     - cycles
     - from the aligned round
   * - forming allowance (``FORM``)
     - 272
     - 272
   * - pipeline from entry to the first placement
     - 7
     - 279
   * - three settling times to the fourth placement (``3 * 9``)
     - 27
     - 306
   * - regular job (``charge(8, 0)``) less the next load (``LOAD_OVERLAP``)
     - 726
     - 1,032
   * - second regular job, less the next load
     - 726
     - 1,758
   * - first final job (``charge(5, 0)``), less the next load
     - 474
     - 2,232
   * - second final job (``charge(5, 0)``)
     - 509
     - 2,741
   * - wait behind three result packets, commit and record (``WIND_DOWN``)
     - 67
     - 2,808

The sum is ``268 + 2 charge(8, 0) + 2 charge(5, 0)``, which leaves 192 cycles
under the deadline of 3,000 cycles. It is 2,990 with ``G = 13`` and 3,172 with
``G = 14``, so at most 13 guaranteed iterations fit the case. Once the final
jobs are placed, the last of them can take extras up to rule 2, which leaves
it 184 spare cycles at ``G = 12``, so it gets at most two extras
(``X(5, 2) = 134``) and its record comes by 2,942 cycles.

The scheduler's unit test (``make test-fair_sched``) plays the case at
``G = 12``. Its reference places each of the 16 jobs at its time in the sum above
and fails on a placement at any other cycle, on a final record after 3,000
cycles, and on a final record without extras after the sum. On every seed it
placed the 16 jobs at those cycles, gave the last regular job no extras where
rules 1 and 2 alone would allow seven, and gave the last final record by 2,942
cycles, with two extras. The top-level tests ``aligned_final_flush`` (9x12
profile) and ``full_aligned_final_flush`` (12x18 profile) of ``make test-top``
run the case through the whole block. They were not run with seven-beat slices
for this chapter.

Staggered first windows
~~~~~~~~~~~~~~~~~~~~~~~

The first windows of an experiment can come 75 cycles apart, patch by patch,
with every experiment ending one round after its first window. With ``s`` the
stamp of patch 0's last round of the first window, patch ``p``'s first job
enters at ``s + 75 p + 272``. Every first job is predicted from its start
round, seven rounds before its window's last round, so when the first jobs of
patches 0 to 3 are placed alone at 279, 354, 429 and 504 cycles, the first job
of patch 4, predicted at 572 cycles, is uncovered, and none of them reserves
extras. The first jobs of patches 4 to 7 are placed without extras as those
engines open (1,005 to 1,230 cycles). The final jobs of patches 0 to 3 enter
at their ``E_p`` and are placed as the second wave's engines open (1,731 to
1,956 cycles), so each of their records comes 1,707 cycles after the patch's
last round. The final jobs of patches 4 to 7 follow from 2,205 cycles on, and
the last of them, placed at 2,430 cycles with no job waiting, can take extras
only within rule 2.

Loads above the budget
----------------------

A patch's jobs follow one another no faster than its charge, ``WIND_DOWN`` and
the seven cycles of the pipeline, because each job enters at ``E_p`` of the
one before. With ``W = 2``, ``C = 1`` and ``G = 12`` that is
``293 + 67 + 7 = 367`` cycles for one committed round. Rounds that arrive
faster than that build a backlog in the detector memory, and each later job
of the experiment is placed longer after its last round than the one before.
The deadline is only promised at the load of the interface chapter, so such a
patch can deliver late records.

Rounds of one patch that arrive closer together than ``FORM``, which the
interface allows, load the detector former above its budget in the same way.
Their rounds reach the window manager late, their requests rise after the
entry time and their jobs are placed later than the timetable would place
them. The records stay exact, and only their latency grows. The top-level test
``round_bursts`` (``make test-top``) sends two rounds of every patch 45 cycles
apart every 1,200 cycles at ``W = 2`` and ``C = 1``, so that sixteen rounds
reach the former within 85 cycles. Every one of the 56 records matched the
model, the latest 1,266 cycles after its last round.

Patch 0 of the top-level test ``final_flush`` (``make test-top``) sends a round
every 150 cycles. Its requests rise before ``E_p`` every time, so the frame port's backpressure
does not delay them, and its eleven jobs are placed one such interval apart.
Measured with eight-beat slices and ``D = 16``, where the interval is 354
cycles, the gap between a job's last round and its placement grows by 204
cycles per job, from 279 cycles for the first job to 2,319 for the final job,
whose record comes 2,575 cycles after its last round. The regular job before
it stays under the deadline, so the final record is the only late one.
