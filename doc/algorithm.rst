Decoding algorithm
==================

This chapter defines the arithmetic of a job exactly enough for a model to
reproduce every decision, iteration count and convergence flag bit for bit.
A job decodes a window of W consecutive rounds of one patch, slots 0 to W - 1,
and commits the first ``n`` of them (C for a normal job, every round for a
final one).

Detectors
---------

Each round has a profile and a phase, set by the patch's selection as described
in the interface chapter. Detector ``d`` of round ``r`` is defined by the
round's phase, with up to 12 valid terms. A term with offset ``k`` and check
``c`` contributes the outcome of check ``c`` in round ``r - k``.

The patch has a start boundary ``S`` (its experiment's start round) and a swap
boundary ``B`` (the round at which its current profile took effect, equal to
``S`` without a swap). Rounds are compared modulo 2^16 by their distance from
``r``. For each valid term:

#. If ``r - k`` lies before ``S``, the term is dropped when ``start_rule`` is 0
   and disables the detector when it is 1.
#. Otherwise, if ``r - k`` lies before ``B``, the term is used when
   ``swap_rule`` is keep, dropped when it is drop, and disables the detector
   when it is disable.
#. Otherwise the term is used.

The detector value is the parity of its used terms. A disabled detector has
value 0 and enable 0. Every other defined detector of the phase (index below
the phase's detector count) has enable 1. Each round is tagged with
``since_start = min(r - S, 7)`` and ``since_swap = min(r - B, 7)``, counted in
rounds and saturating, so a distance that has reached 7 stays 7 when round
numbers wrap.

Fixed-point formats
-------------------

With message width ``w`` (5 to 8), messages are signed and saturate
symmetrically at ``M = 2^(w-1) - 1``. Posteriors have ``w + 2`` bits and
saturate at ``Q = 2^(w+1) - 1``. ``sat_M(x) = max(-M, min(M, x))`` and likewise
``sat_Q``. A posterior's hard decision is 1 when it is negative. Priors are
5-bit unsigned values, used as positive log-likelihood ratios.

Window layout
-------------

The posteriors of the window and of the history rounds are held in banks,
placed as the engine chapter gives (Posterior banks). The placement does not
change the arithmetic, but it limits the beats: the edges of one beat must
lie in different banks, which holds exactly when their bank keys differ. The
key of an edge depends only on its mechanism and lookback, so the rule holds
in every window slot. Packets and committed history keep 288 bits per round
(bit ``288 s + m``).

Each window slot ``s`` has its round's profile, phase, ``since_start`` and
``since_swap``. The window's beats are the beats of slot 0's phase in order,
then those of slot 1, and so on, ``B_total`` beats in all. The beat at
position ``j`` of this list uses message row ``j``. A round slice has at most
7 beats (``BEATS_PER_SLICE``), so ``B_total`` is at most ``7 W`` and the
message memory has 56 rows at W = 8. The profile image keeps room for 8 beats
a phase, and the store refuses a profile with a slice of more than 7 beats
when it is activated. A beat takes at most one edge per bank, so a slice
needs at least as many beats as the larger of ``ceil(edges / 128)`` and its
busiest bank's edge count.

Each valid lane of a beat of slot ``s`` is an edge of the check ``(s, det)`` to
mechanism ``mech`` of window slot ``t = s - back``. Its class is:

* masked, when ``back > since_start(s)``, or when ``back > since_swap(s)`` and
  ``keep`` is 0, or when ``t >= 0`` and ``mech`` is at or beyond the mechanism
  count of slot ``t``'s phase;
* history, when it is not masked and ``t < 0``, reading committed decision
  ``h = t + 6`` (0 is the round six before the window, 5 the round just before
  it) of mechanism ``mech``;
* active otherwise.

The folded syndrome of check ``(s, det)`` is its syndrome bit (zero when the
detector is disabled) XORed with the committed decisions of its history edges.
Committed decisions of rounds before the experiment start, or not yet
committed, are zero.

Split checks
~~~~~~~~~~~~

A check may start in the last lanes of beat ``b`` and continue in the first
lanes of beat ``b + 1`` of the same slot, when the phase's ``continued`` bit
of beat ``b`` is set. Each of the two runs of lanes is a part of the check.
The check's edges, in lane order, are those of its part in beat ``b``
followed by those of its part in beat ``b + 1``, at most 12 in all. A split
check has one syndrome bit, one folded syndrome and one enable, and its
history edges in both parts fold into that syndrome. A check never continues
into the first beat of a slot or into an idle slot, so the last beat of a
slot is never continued. The interface chapter gives the lane rules of the
``continued`` field.

Initialisation
--------------

Every posterior starts at the prior of its mechanism in its slot's profile and
phase, and at 0 for a mechanism index at or beyond the phase's mechanism count.
Every message starts at 0.

Schedule and the slot rule
--------------------------

The engine issues one beat per cycle slot, never stalling inside a job. An
iteration takes ``L = max(B_total, D)`` slots: the window's beats in order,
followed by ``L - B_total`` idle slots. ``D = 17`` is the pipeline depth.
Iterations follow one another without a gap, so iteration ``i`` (counting from
1) of a leg starts at slot ``(i - 1) L`` of that leg.

A beat issued at slot ``n`` reads posteriors that hold the updates of every
beat issued at slots up to ``n - D`` and of no later beat. It reads the
message row that its beat wrote in the previous iteration, or 0 in the first
iteration of a leg. Updates of one beat never meet in one bank, so their order
does not matter.

Check-node update
-----------------

For each check of a beat, with posteriors ``P_e`` and old messages ``C_e`` of
its active edges:

#. ``V_e = sat_M(P_e - C_e)``, sign ``s_e = (V_e < 0)``, magnitude ``|V_e|``.
#. ``min1`` and ``min2`` are the smallest and second smallest magnitude,
   ``idx`` the lowest position in the check's edge order holding ``min1``.
   With one active edge, ``min2 = M``.
#. ``parity`` is the folded syndrome XOR every ``s_e``.
#. The new message of edge ``e`` has magnitude
   ``floor(alpha * (e == idx ? min2 : min1) / 16)`` and is negative exactly
   when ``parity XOR s_e`` is 1 and the magnitude is not 0.
#. ``delta_e = C_new_e - C_e`` is added to the posterior in its bank,
   ``P_e = sat_Q(P_e + delta_e)``, and ``C_new_e`` is stored in the message row.

Each check uses ``alpha`` of its own slot's profile, so a window that spans a
profile swap normalises each check by its own profile.

A split check is decoded as one check over the edges of both parts. Each part
is read at the slot of its own beat, so the part in beat ``b`` reads
posteriors one slot earlier than the part in beat ``b + 1``, and each part's
old messages come from its own beat's message row. ``min1``, ``min2``,
``idx`` and ``parity`` are taken over both parts, and both parts use the same
values. The check's enable applies to both parts. The new messages of each part are stored in its own beat's row, and
its deltas are applied with its own beat's update, as if that beat had
computed them.

A disabled check (enable 0) sends zero messages on every edge, so its
posteriors are never changed through it. Masked and history edges carry no
message. A check with no active edge writes nothing.

Convergence
-----------

Iteration ``i`` has converged when both hold:

#. every enabled check read posteriors whose hard decisions, on its active
   edges, XOR to its folded syndrome, and
#. no posterior update from a beat issued at a slot from
   ``t_i - D + 1`` to ``t_i + L - 1`` changed a hard decision, where ``t_i`` is
   the slot of the iteration's first beat.

A split check is tested once, at its second beat, with the hard decisions
of both parts as each part read them against its one folded syndrome. The test uses the hard decision of the
posterior read, never the sign of ``V_e``. An edge that reads ``P_e = +2``
with ``C_e = +5`` has ``V_e`` negative and hard decision 0.

When both hold, every check was satisfied by the final hard decisions, so a
converged decision reproduces the window's folded syndrome. The job's decision is the
hard decisions once every update of the iteration has landed. A job stops at
the first converged iteration, or after its last permitted iteration with the
``failed`` flag and that iteration's decision. Work of a later iteration that
had already started is discarded and changes nothing that is reported.

The reported decision covers the committed slots ``0`` to ``n - 1``, bit
``288 s + m``, with zero for every mechanism at or beyond its phase's count.
``iterations`` is the index of the reported iteration.

Iteration budget and restart legs
---------------------------------

A job runs at most ``ITER.guaranteed`` iterations unless the scheduler grants
extra iterations, one at a time, up to ``ITER.maximum`` in all. The
guaranteed iterations form leg 0 and start from the priors. Extra iterations
follow the profile's restart legs 1 to 3 in order: leg ``k`` runs its
configured iterations, and a leg with 0 iterations ends the list, after which
the last leg continues without a further restart. The restart table and the
``gamma`` values are those of window slot 0's profile. The product
``gamma_k * (P_last - prior)`` is rounded towards minus infinity. At the start of leg ``k`` every update has landed,
every message is reset to 0, and every posterior is reset in its bank to
``sat_Q(prior + floor(gamma_k * (P_last - prior) / 16))``, where ``P_last`` is
its value at the end of the previous leg. Slot numbering restarts with the
leg. A leg switch costs at most 32 cycles.

Ordered-statistics pass
-----------------------

A job whose start reserves the pass and whose last permitted iteration does
not converge is finished by an OSD-0 pass on the engine that ran it. The pass
starts from the posteriors ``P`` at the end of the reported iteration, with
every update of that iteration landed and none of a later one. Its result is
the same whichever row the elimination takes as a pivot and wherever it stops,
so the rules below fix every reported bit.

#. Candidates. Every mechanism ``m`` of a window slot ``t`` (``0 <= t < W``)
   below the mechanism count of slot ``t``'s phase is a candidate. No window
   round lies before the start boundary, and the swap boundary masks edges
   rather than mechanisms, so no candidate is excluded by a boundary.
#. Ranking. Candidates are ordered by ``P``, lowest first, and equal values by
   window index ``288 t + m``, lowest first. The first ``M = 128`` candidates
   (``OSD_CANDIDATES``) are kept, and candidate ``k`` of the order has rank
   ``k``. A window with fewer candidates keeps them all.
#. Rows. Every enabled check of the window, a split check counted once,
   whose active edges reach a kept candidate gives one row. Bit ``k`` of the
   row is the parity of the check's active edges to the candidate of rank
   ``k``, and the row's syndrome bit is the check's folded syndrome. Masked
   and history edges, and active edges to candidates that were not kept,
   contribute no bit. A disabled check gives no row.
#. Elimination. For ``k`` from 0 to ``M - 1``, among the rows not yet pivoted,
   one with bit ``k`` set (if any) becomes the pivot of column ``k`` and is
   added to every other row with bit ``k`` set, syndrome bit included. The
   elimination may stop after any column at which every row not yet pivoted
   has syndrome 0.
#. Decision. The decision of the kept candidate of rank ``k`` is the syndrome
   bit of column ``k``'s pivot row when column ``k`` has a pivot, and 0
   otherwise. Every other mechanism's decision is 0.

The pass ends without a solution in three ways, and reports the first that
applies in this order:

#. an enabled check with folded syndrome 1 whose active edges reach no kept
   candidate (``OSD_UNREACHED``),
#. more than ``R = 384`` rows (``OSD_ROWS``, outcome ``OSD_ROWS_OVER``),
#. a row not pivoted after column ``M - 1`` with syndrome 1
   (``OSD_UNSPANNED``).

Otherwise the pass has found a solution (``OSD_FOUND``), which reproduces the
folded syndrome of every enabled check. Its decision is reported as
converged, with the bit that says it came from the pass, and ``iterations``
stays the index of the last iteration. A pass without a solution, or one
revoked before its decision is complete, reports the BP decision of the last
iteration with ``failed`` set, as without the pass. The decision reported
covers the committed slots as in Convergence, bit ``288 s + m``.

Observables
-----------

The commit unit projects the decision onto the patch's two observables. For
observable ``j`` the flip is the parity of ``decision[s][m] AND mask_j[m]`` over
committed slots ``s`` and mechanisms ``m``, with the mask of slot ``s``'s
profile and phase.

Committed history
-----------------

After a result is committed, the decisions of its ``n`` committed rounds
become the patch's committed history, and the six most recently committed
rounds travel with every later job. A job whose window starts at round ``R``
carries the committed decisions of rounds ``R - 6`` to ``R - 1``, zero for
rounds that were never committed in the current experiment.
