Scheduling
==========

The fair scheduler shares the engines among the patches so that every job
meets its deadline and no patch's noise or profile changes another patch's
decisions or timing. It dispatches from a timetable rather than from the
engines' actual progress. Each job is charged a fixed time when it is placed,
whatever it really uses, and every later decision is taken against those
charges.

Deadlines and dispatch
----------------------

A job's deadline is the arrival stamp of its window's last round plus 2,400
cycles. Ready jobs are dispatched earliest deadline first, with patch
round-robin between equal deadlines. At most one job is assigned per cycle,
from registered state.

Each engine ``e`` has a reservation end ``R_e`` in the timetable. An engine is
eligible when ``R_e`` has passed and no job is pending for it (a dispatched job
whose packet has not yet started on the engine counts as pending). Among
eligible engines the one with the lowest job-channel occupancy wins, and the
lowest index breaks a tie. A job that finds no eligible engine waits in the
scheduler, never behind a running job. When a job is placed on engine ``e`` at
cycle ``t``, ``R_e`` becomes ``t + charge(W, x)``, where ``x`` is the number of
extra iterations reserved for it.

The charge is the worst case for the window length, so it never depends on the
window's profile or on how the job converges::

    L_max(W)     = max(8 W, 16)
    charge(W, x) = LOAD + (G + x) * L_max(W) + D + UNLOAD

with ``G`` the guaranteed iterations (``ITER.guaranteed``), ``D = 16`` the
pipeline depth, ``LOAD = 35`` cycles for dispatch and the job packet, and
``UNLOAD = 37`` cycles for 18 decision rows and a result packet of 19 flits.
An engine must accept the next job's packet while it unloads, so ``LOAD``
overlaps the previous job's unload in a busy engine.

An engine that finishes early stays idle until ``R_e``. That idle time is the
price of isolation: whether patch A's job converges after 3 iterations or 12,
patch E is dispatched at the same cycle and gets the same extras.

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
of its jobs is placed and capped at 32. When a job is placed, the scheduler
reserves ``x`` extra iterations for it, the largest value for which all of the
following hold.

#. ``x`` is at most the patch's credit and at most
   ``ITER.maximum - ITER.guaranteed``.
#. ``t + charge(W, x) + WIND_DOWN <= deadline``, where ``WIND_DOWN = 67`` cycles
   covers the wait behind three other engines' result packets of 19 flits and
   the commit of the record.
#. No other job is waiting at ``t``.
#. The jobs predicted to become ready before ``t + charge(W, x)`` are no more
   than the engines whose ``R`` ends before then, not counting this one.

The credit falls by ``x`` at placement. The engine is told ``x`` on its
sideband together with ``G`` and runs extra iterations only while its job has
not converged, up to ``G + x`` in all. Extra iterations follow the restart legs
of the profile. The guaranteed iterations never contain a leg switch, so the
charge needs no switch time. A leg switch among the extras costs at most
``LEG_SWITCH = 32`` cycles, which is taken from the reserved time by counting
each switch as one iteration of the charge.

Predictions come from each patch's round period register. The next regular
job of a running patch is predicted at the stamp of its last accepted round
plus the period times the rounds it still needs.

Revocation
----------

A job whose arrival was not predicted (a final job, or a job after a late
round) and that finds no eligible engine early enough to meet its deadline
revokes the reservation of the running job with the most reserved extras left.
That engine ends its job at the last completed iteration, and its ``R`` is cut
to the end of the revocation, about ``D + 18`` cycles after the current
iteration ends. Revocation takes away only reserved extras, never guaranteed
iterations.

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
   * - dispatch and job packet of 28 flits (``LOAD``)
     - 35
   * - 12 iterations of 64 beats and the pipeline drain
     - 784
   * - unload of up to 18 rows and a result packet of up to 19 flits (``UNLOAD``)
     - 37
   * - wait behind three result packets, commit and record (``WIND_DOWN``)
     - 67

A regular job of W = 8 is charged 856 cycles. When all eight patches finish
a window in the same round, the first four jobs start within about 300 cycles
and the second wave commits about 2,040 cycles after the last round, which
leaves about 360 cycles under the deadline.

The harder case ends every experiment one round after such a window. Each
patch then needs a final job of five rounds after its regular job has
committed, with a deadline 3,000 cycles after the aligned round (its own last
round arrives 600 cycles later). A final job of five rounds is charged
``35 + 12 * 40 + 16 + 37 = 568`` cycles. Each engine runs two regular and two
final jobs, with the loads of the second to fourth overlapped, so its last
record comes at about ``171 + 35 + 2 * 821 + 2 * 533 + 67 = 2,981`` cycles. This
meets the deadline with about 19 cycles to spare, so the overlap of job loading
is required, and a final job must never be charged extras while regular jobs
wait.
