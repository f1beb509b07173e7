Interface
=========

Fanning-BPD is seen through five ports on one clock: a syndrome stream in, a
frame-update stream out, a profile write port, a register port and an
interrupt. This chapter specifies what is visible at those ports. The decoding
arithmetic that decides the contents of every frame update is given in the
chapter on the decoding algorithm, and a test can predict every record from
the two chapters together.

Configuration
-------------

One configuration struct (``fbp_pkg::fbp_cfg_t``) carries the sizes that may
vary. The shipped configuration is ``FBP_DEFAULT_CFG``.

.. list-table::
   :header-rows: 1

   * - field
     - shipped
     - supported
     - meaning
   * - ``patches``
     - 8
     - 1 to 8
     - logical patches decoded at once
   * - ``window_rounds``
     - 8
     - 2 to 8
     - largest window length W that software may set
   * - ``engines``
     - 4
     - 1 to 4
     - min-sum engines in the pool
   * - ``msg_width``
     - 6
     - 5 to 8
     - check-to-variable message width in bits, posteriors are two bits wider
   * - ``job_stages``, ``table_stages``, ``result_stages``
     - 4
     - 1 to 8
     - elastic buffer stages in each channel of the three subnetworks

The fixed limits are 288 checks, 96 detectors, 288 error mechanisms and 864
edges per round, at most 8 beats of 128 edges per round, detectors of up to 12
terms reaching at most 6 rounds back, and 4 profile slots of up to 6 phases.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - the only clock, 600 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released synchronously inside
   * - ``s_axis_syn_*``
     - in
     - 64 data, 24 user
     - round packets, AXI4-Stream slave (``tvalid``, ``tready``, ``tdata``, ``tuser``, ``tlast``)
   * - ``m_axis_frm_*``
     - out
     - 64 data
     - frame-update records, AXI4-Stream master (``tvalid``, ``tready``, ``tdata``, ``tlast``)
   * - ``s_axi_prof_*``
     - in
     - 32 address, 64 data, 4 id
     - profile images, AXI4 write channels AW, W and B only
   * - ``s_apb_*``
     - in
     - 16 address, 32 data
     - registers, APB4 slave (``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``, ``pready``, ``prdata``, ``pslverr``)
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high one cycle after an enabled cause is pending in ``IRQ_STATUS``

Reset
-----

``rst_ni`` is asserted asynchronously and released through a two-stage
synchroniser. While it is low and for two cycles after it rises, ``tready``,
``awready``, ``wready``, ``bvalid``, ``m_axis_frm_tvalid``, ``pready`` and
``irq_o`` are low, so no port accepts or offers a transfer. Reset returns every
register to its default, empties every buffer and engine, marks every profile
slot empty and clears the stamp counter. A transfer offered in the first cycle
in which ``tready`` (or ``awready``, ``wready``, ``pready``) is high is accepted
normally.

The per-patch flush (``P_CTRL.flush``) is the only partial reset. It is
described with the patch states below.

Round packets
-------------

A round packet carries one patch's check outcomes of one round. It has exactly
five beats and ``tlast`` is set on the fifth. Beat ``b`` carries checks
``64 b`` to ``64 b + 63`` with check ``64 b + i`` in bit ``i``. Checks beyond the
count measured by the round's phase, and bits 32 to 63 of the fifth beat, are
ignored. ``tuser`` is the same on every beat of a packet.

.. list-table::
   :header-rows: 1

   * - ``tuser`` bits
     - field
     - meaning
   * - 23:22
     - reserved
     - ignored
   * - 21
     - ``end``
     - the last round of the experiment
   * - 20
     - ``start``
     - the first round of an experiment
   * - 19:4
     - ``round``
     - round number, compared modulo 2^16
   * - 3:0
     - ``patch``
     - patch index, below ``CFG.patches``

``tready`` is high whenever the block is out of reset. The ingress never
lowers it, whatever state any patch is in, so one patch can never hold back
another. A packet is accepted or dropped as a whole. The cycle in which the
fifth beat is accepted is the packet's arrival. The arrival stamp is the value
of the free-running 16-bit cycle counter (``TIME``) in that cycle, and every
latency and deadline below is measured from the stamp of a window's last round.

Patch states
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - code
     - meaning
   * - ``DISABLED``
     - 0
     - ``P_CTRL.enable`` is clear, every packet is dropped
   * - ``ARMED``
     - 1
     - enabled, waiting for a packet with ``start``
   * - ``RUNNING``
     - 2
     - an experiment is in progress, the expected round is tracked
   * - ``ENDING``
     - 3
     - a round with ``end`` was accepted and is not yet committed by a final record
   * - ``FAULTED``
     - 4
     - a fault stopped the patch, until software flushes it
   * - ``FLUSHING``
     - 5
     - a flush is in progress

Setting ``P_CTRL.enable`` moves a ``DISABLED`` patch to ``ARMED``. Clearing it
moves an ``ARMED``, ``RUNNING`` or ``ENDING`` patch to ``DISABLED`` after an
implicit flush. In ``ARMED``, a packet with ``start`` is accepted, its round
becomes the patch's start boundary, and the expected round becomes its round
plus one. The packet may carry ``end`` as well. In ``RUNNING``, a packet
without ``start`` whose round equals the expected round is accepted and the
expected round advances. A packet with ``end`` moves the patch to ``ENDING``.

In ``ENDING`` a packet with ``start`` is accepted as the first round of the
next experiment, at any round number, even while the old experiment's final
job is still pending. The next experiment's rounds are stored behind the old
ones and its first window is issued only after the old experiment's final
record. Any other packet in ``ENDING`` is dropped and counted. The patch
returns to ``RUNNING`` with the new experiment at once.

Ingress events
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - action
   * - round behind the expected round (``expected - round`` modulo 2^16 in 1 to 32,767)
     - packet dropped, ``REPEATS`` and ``DROPS`` counted, nothing else changes
   * - round ahead of the expected round (``round - expected`` modulo 2^16 in 1 to 32,768)
     - packet dropped, patch faulted with cause ``MISSING``
   * - packet with ``start`` in ``RUNNING``, or without ``start`` in ``ARMED`` or ``ENDING``
     - packet dropped, ``DROPS`` counted
   * - packet for a ``DISABLED``, ``FAULTED`` or ``FLUSHING`` patch
     - packet dropped, ``DROPS`` counted
   * - ``tlast`` before the fifth beat, a sixth beat without ``tlast``, or ``tuser`` changing inside a packet
     - beats dropped up to and including ``tlast``, ``DROPS`` of the first beat's patch counted
   * - ``patch`` not below ``CFG.patches``
     - beats dropped up to and including ``tlast``, global ``MALFORMED`` counted
   * - the patch's ingress share already holds two rounds when the first beat arrives
     - packet dropped, patch faulted with cause ``SHARE``

A round holds its place in the patch's share until the detector former has
taken its last beat, at least seven cycles after its own last beat, so one
patch's packets must start at least ten cycles apart. Closer packets of one
patch can fault it with ``SHARE``.

The checks of a round are made on its first beat, against the patch state that
results from every earlier packet. A malformed packet changes no state but its
counter, so a well-formed packet after it is judged as if it had not come.

Frame-update records
--------------------

Every job produces one record of one beat with ``tlast`` set. Records of one
patch leave in round order. Records of different patches leave in the order
their results reach the commit unit, which is free. ``m_axis_frm_tvalid`` stays
high and ``tdata`` stable until ``tready``, and a record is never dropped under
backpressure. Backpressure that lasts long enough stalls the engines and can
make later records late.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 63:57
     - reserved
     - zero
   * - 56:54
     - ``fault_cause``
     - for a fault record: 1 ``MISSING``, 2 ``SHARE``, 3 ``DET_FULL``, 4 ``SOFTWARE``
   * - 53:38
     - ``latency``
     - cycles from the stamp of the window's last round to the cycle in which the record is first offered, modulo 2^16
   * - 37:36
     - reserved
     - zero
   * - 35:30
     - ``iterations``
     - iterations of the reported decision
   * - 29
     - ``fault``
     - a fault record, no decision
   * - 28
     - ``final``
     - the experiment's final record
   * - 27
     - ``late``
     - ``latency`` above 2,400 cycles
   * - 26
     - ``failed``
     - the decision did not converge
   * - 25:24
     - ``observables``
     - Pauli-frame flips of observables 1 and 0 from the committed rounds
   * - 23:20
     - ``rounds``
     - committed rounds, 1 to 8, zero in a fault record
   * - 19:4
     - ``first_round``
     - the first committed round, or for a fault record the expected round at the fault
   * - 3:0
     - ``patch``
     - patch index

A job whose reserved extra iterations are revoked (see the scheduling chapter)
gives a record with ``failed`` set and the iterations it ran, never fewer than
``ITER.guaranteed``.

The observables of a record are the parity, over every committed round ``s`` and
mechanism ``m``, of ``decision[s][m]`` and the mask bit of that round's profile
and phase for the observable. When a patch faults, exactly one fault record is
emitted for it, after every record already past the commit unit's checks, and
no further record of the patch appears until it is flushed.

Jobs and windows
~~~~~~~~~~~~~~~~

A patch's rounds are committed exactly once and in order. Its window length W
and commit depth C come from ``P_CTRL`` with ``2 <= W <= CFG.window_rounds`` and
``1 <= C < W``. A job is issued when the patch holds at least W uncommitted
rounds of its current experiment and has no job outstanding. It decodes the W
oldest uncommitted rounds and commits the first C. When the experiment's
``end`` round is stored, a job is normal while more than W uncommitted rounds
remain. Otherwise the job is final: it decodes every remaining round (at most
W, and fewer for an experiment shorter than W) and commits all of them. A
final record has ``final`` set and the patch then returns to ``ARMED``, or to
``RUNNING`` when the next experiment has already started.

No job is issued for a patch that holds fewer than W rounds and no ``end``
round, so the first windows after a start wait for W rounds.

Deadline
~~~~~~~~

A record is late when its ``latency`` exceeds 2,400 cycles. A late record is
delivered with ``late`` set, counted in ``LATE`` and raises the ``late``
interrupt cause. The block is sized so that no record is late at full load
(eight patches, one round per microsecond each, 12 iterations guaranteed per
job) with the frame consumer always ready.

Profile port
------------

Profiles are written through the AXI4 write channels into four slots. Only
INCR bursts of 64-bit beats (``awsize`` 3, ``awaddr`` aligned to 8 bytes) are
taken. A burst is checked as a whole when its address is accepted. If any check
fails, no beat of the burst is written and the response is ``SLVERR``.
Otherwise every beat is written, except a beat whose ``wstrb`` is not all ones,
which is ignored and turns the response into ``SLVERR``. One B response is
returned per burst, in order, with ``bid`` equal to ``awid``.

.. list-table::
   :header-rows: 1

   * - address bits
     - field
     - values
   * - 31:22
     - zero
     - other values fail the burst
   * - 21:20
     - ``slot``
     - profile slot 0 to 3
   * - 19:17
     - ``phase``
     - 0 to 5, or 7 for the slot-level tables
   * - 16:14
     - ``table``
     - table kind, below
   * - 13:3
     - ``index``
     - 64-bit word within the table
   * - 2:0
     - zero
     - byte offset

.. list-table::
   :header-rows: 1

   * - table
     - phase
     - words
     - contents
   * - 0 slot header
     - 7
     - 1
     - phase count, normalisation factor, restart legs
   * - 1 phase header
     - 0 to 5
     - 1
     - check, detector, mechanism and beat counts of the phase
   * - 2 detectors
     - 0 to 5
     - 288
     - word ``3 d + w`` holds terms ``4 w`` to ``4 w + 3`` of detector ``d``
   * - 3 beats
     - 0 to 5
     - 512
     - word ``64 b + l / 2`` holds lane ``l`` of beat ``b``, even lanes in bits 31:0
   * - 4 priors
     - 0 to 5
     - 24
     - word ``m / 12`` holds the prior of mechanism ``m`` in bits ``5 (m mod 12)`` up
   * - 5 observables
     - 0 to 5
     - 9
     - word ``m / 32`` holds the masks of mechanism ``m`` in bits ``2 (m mod 32)`` (observable 0) and the bit above (observable 1)
   * - 7 activate
     - 7
     - 1
     - bit 0 set activates the slot, clear deactivates it

A burst fails when a word it covers lies outside the table (``index`` at or
beyond the word count), when the phase field does not fit the table, when the
table kind is 6, or when the slot is in use. A slot is in use while any patch
selects it (the active or the pending selection) or any stored round, job or
result was formed from it. A successful write to any table of a slot returns
the slot to ``LOADING`` and makes it unselectable until it is activated again.

Image words
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - slot header
     - 3:0
     - ``phases``, 1 to 6
   * - slot header
     - 11:8
     - ``alpha``, the normalisation factor in sixteenths
   * - slot header
     - ``16 k + 5 : 16 k`` for k = 1 to 3
     - iterations of restart leg k, zero ends the list
   * - slot header
     - ``16 k + 11 : 16 k + 8`` for k = 1 to 3
     - memory strength ``gamma`` of leg k, in sixteenths
   * - phase header
     - 15:0, 31:16, 47:32, 55:48
     - checks (up to 288), detectors (up to 96), mechanisms (up to 288), beats (1 to 8)
   * - detector term (16 bits)
     - 8:0, 11:9, 12, 14:13, 15
     - ``check``, ``offset`` (rounds back, 0 to 6), ``start_rule`` (0 drop, 1 disable), ``swap_rule`` (0 keep, 1 drop, 2 disable), ``valid``
   * - beat lane (32 bits)
     - 8:0, 11:9, 12, 13, 14, 22:16
     - ``mech``, ``back`` (rounds back, 0 to 6), ``first`` (the lane starts a check), ``keep`` (the edge survives a swap boundary), ``valid``, ``det`` (the check's detector index)

Unused and reserved bits must be written as zero. A detector term of round
``r`` with offset ``k`` reads check ``check`` of round ``r - k``. A beat lane of
a check of round ``r`` is an edge to mechanism ``mech`` of round ``r - back``.
The valid lanes of a beat are lanes 0 to n - 1, and each check occupies
contiguous lanes from a lane with ``first`` set, so a check lies in one beat.
A detector must occupy at most one such segment in its phase. Every beat,
detector and prior word that the phase headers bring into use must be written
before activation, because the checks read them and unwritten words hold no
defined value.

Activation and load-time checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to the activate word of a slot that is not in use starts its
checks. The slot is ``CHECKING`` until every earlier table write has reached
every replica and the checks below have run over the slot's tables as they
stand. The B response of the activate write is returned only then, ``OKAY``
when the slot became ``ACTIVE`` and ``SLVERR`` when a check failed, in which
case the slot is left in ``LOADING`` and ``STORE_STATUS`` holds the error code.
Writing 0 returns an unused slot to ``EMPTY``.

.. list-table::
   :header-rows: 1

   * - code
     - failed check
   * - 1
     - two valid lanes of one beat map to one bank, that is ``(mech - 32 back) mod 128`` repeats
   * - 2
     - an index out of range: ``mech`` at or beyond the phase's mechanisms, ``det`` at or beyond its detectors, or a term's ``check`` at or beyond the checks of the phase it reads
   * - 3
     - a beat count of 0 or above 8, or a phase count of 0 or above 6
   * - 4
     - a term offset or lane ``back`` above 6
   * - 5
     - a lane layout fault: a valid lane after an invalid one, lane 0 of a valid beat without ``first``, a check of more than 12 lanes, or one detector split over two check segments

The phase that a term or lane reads is the profile's phase ``k`` steps earlier,
modulo the phase count.

Profile selection
~~~~~~~~~~~~~~~~~

``P_PROFILE`` holds a pending selection of slot, starting phase and effective
round for each patch. A write naming a slot that is not ``ACTIVE`` gets
``PSLVERR`` and changes nothing. For an ``ARMED``, ``ENDING`` or ``DISABLED`` patch the
pending selection takes effect at the next start round, whose phase is the
starting phase. A start round with no pending selection keeps the active slot
and starts at the starting phase of the selection that made it active. For a ``RUNNING`` patch it takes effect at the first round at
or after the effective round (``round - effective`` modulo 2^16 below 2^15)
that the detector former processes after the write. That round becomes the
patch's swap boundary and gets the starting phase. Software should write the
selection at least one round period ahead of the effective round. Later, the
swap can land on a later round, and which one is free. Without a swap, the
phase advances by one per round, modulo the profile's phase count.

An AXI write to a slot and a ``P_PROFILE`` write selecting that slot can meet.
Exactly one of them succeeds and which one is free.

Registers
---------

Registers are 32 bits wide on the APB4 port. ``pready`` is high in every access
out of reset, so there are no wait states. A read or write of an unmapped
address, or a write to a read-only register, gets ``PSLVERR`` and has no
effect. ``pstrb`` must be all ones for a write, otherwise ``PSLVERR``. Counters
are 32 bits, saturate, and are cleared by reset and by the patch's flush.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4642_5044
   * - 0x004
     - ``CONFIG``
     - RO
     - ``patches`` 3:0, ``window_rounds`` 7:4, ``engines`` 11:8, ``msg_width`` 15:12
   * - 0x008
     - ``CTRL``
     - RW
     - ``enable`` 0 (default 1): when clear every round packet is dropped as for a disabled patch
   * - 0x00C
     - ``ITER``
     - RW
     - ``guaranteed`` 5:0 (default 12), ``maximum`` 13:8 (default 32), ``guaranteed`` at least 1 and at most ``maximum``
   * - 0x010
     - ``TIME``
     - RO
     - free-running stamp counter 15:0
   * - 0x014
     - ``STORE_STATUS``
     - RO
     - state of slot k in bits ``2 k + 1 : 2 k`` (0 empty, 1 loading, 2 checking, 3 active), error code of the last activation 11:8 (0 when it passed), its slot 13:12
   * - 0x018
     - ``MALFORMED``
     - RO
     - packets dropped with a patch index out of range
   * - 0x01C
     - ``STALE``
     - RO
     - results discarded by the commit unit
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - ``fault`` 0 (a patch faulted), ``late`` 1 (a late record), ``store`` 2 (an activation failed)
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - enables of the three causes, default 0
   * - 0x028 to 0x0FC
     - reserved
     - 
     - statistics
   * - ``0x100 + 0x40 p``
     - ``P_CTRL``
     - RW
     - ``enable`` 0, ``W`` 7:4 (default ``CFG.window_rounds``), ``C`` 11:8 (default ``CFG.window_rounds / 2``, rounded down), ``flush`` 16 (write 1, reads 1 while a flush runs)
   * - ``+0x04``
     - ``P_PROFILE``
     - RW
     - pending ``slot`` 1:0, ``phase`` 6:4, ``effective round`` 31:16
   * - ``+0x08``
     - ``P_ACTIVE``
     - RO
     - active ``slot`` 1:0, ``phase`` of the last formed round 6:4, ``pending`` 8, swap boundary round 31:16
   * - ``+0x0C``
     - ``P_PERIOD``
     - RW
     - round period in cycles 15:0 (default 600)
   * - ``+0x10``
     - ``P_STATUS``
     - RO
     - ``state`` 2:0, ``fault_cause`` 6:4, expected round 31:16
   * - ``+0x14``
     - ``ROUNDS``
     - RO
     - rounds accepted
   * - ``+0x18``
     - ``JOBS``
     - RO
     - jobs issued
   * - ``+0x1C``
     - ``COMMITS``
     - RO
     - decision records emitted
   * - ``+0x20``
     - ``DROPS``
     - RO
     - packets dropped for the patch
   * - ``+0x24``
     - ``REPEATS``
     - RO
     - repeated rounds
   * - ``+0x28``
     - ``FAILURES``
     - RO
     - records with ``failed``
   * - ``+0x2C``
     - ``LATE``
     - RO
     - records with ``late``
   * - ``+0x30``
     - ``MAX_LATENCY``
     - RO
     - largest ``latency`` of a decision record 15:0
   * - ``+0x34``
     - ``FAULTS``
     - RO
     - faults of the patch
   * - ``+0x38``
     - ``P_WEIGHT``
     - RW
     - extra-iteration credit added per job 5:0 (default 0)

``W`` and ``C`` may be written only while the patch is ``DISABLED`` or
``ARMED``. A write that sets ``C`` at or above ``W``, ``W`` below 2 or above
``CFG.window_rounds``, or changes them in another state gets ``PSLVERR`` and
changes nothing. The reset values keep these rules in every supported
configuration: ``W`` = 8 and ``C`` = 4 when shipped, and ``W`` = 2 and
``C`` = 1 in a build whose largest window is 2. Setting ``enable`` needs an
active pending or active profile selection, otherwise ``PSLVERR``.

Faults and flush
----------------

A faulted patch issues no new job, its job on an engine is revoked, results of
its jobs are discarded, and its fault record is emitted. A patch being flushed
is treated alike. The revocation ends only the reserved extra iterations of
the job (see the scheduling chapter, Halted patches). Its ``revoke`` reaches
the engine 2 to 10 cycles after the patch enters ``FAULTED`` or ``FLUSHING``,
and the engine stops the job at the first iteration it completes at or past
``ITER.guaranteed``. From 8 cycles after the patch enters either state, its
predicted next job no longer limits the extra iterations of other patches'
jobs. Writing
``P_CTRL.flush`` moves the patch to ``FLUSHING``. The flush waits until no job
packet of the patch is partly sent and the commit unit holds no result of the
patch that has passed its checks, including the transfer of its decisions to
the window manager. It then clears the patch's ingress share, check history,
detector memory, committed history and counters (the profile selection is
kept), advances its epoch (so any
result of an older job is discarded) and returns it to ``ARMED``, or to
``DISABLED`` when ``enable`` is clear. No round, job or result of the patch from
before the flush changes any state after it, and no flush or fault of one
patch changes any state of another.

.. list-table::
   :header-rows: 1

   * - event
     - action
   * - commit later than the deadline
     - record with ``late``, ``LATE`` counted, interrupt cause
   * - job not converged within its iterations
     - record with ``failed`` and the last completed iteration's decision, ``FAILURES`` counted
   * - detector memory of the patch full (16 rounds stored)
     - round dropped, patch faulted with cause ``DET_FULL``
   * - result with a stale epoch or for a faulted patch
     - result discarded, ``STALE`` counted
