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

The other limits are fixed in every build.

.. list-table::
   :header-rows: 1

   * - limit
     - value
   * - checks measured per round
     - 288
   * - detectors per round
     - 96
   * - error mechanisms per round
     - 288
   * - edges per round
     - 864
   * - beats per round, of 128 lanes each
     - 7
   * - terms per detector
     - 12
   * - rounds a detector term or an edge reaches back
     - 6
   * - profile slots
     - 4
   * - phases per profile
     - 6

A round slice (the beats of one phase) may have up to 7 beats, and every
job is charged for 7 beats a slice whatever its image uses.

Ports
-----

Every port is synchronous to ``clk_i``. The profile port carries only the
AXI4 write channels, and the AXI4 signals not listed (``awlock``,
``awcache``, ``awprot``, ``awqos``, ``awregion`` and the user signals) are not
present.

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
     - reset, active low, asserted asynchronously and released through a two-stage synchroniser
   * - ``s_axis_syn_tvalid``
     - in
     - 1
     - round packets, AXI4-Stream slave
   * - ``s_axis_syn_tready``
     - out
     - 1
     -
   * - ``s_axis_syn_tdata``
     - in
     - 64
     - check outcomes
   * - ``s_axis_syn_tuser``
     - in
     - 24
     - patch, round and flags (see Round packets)
   * - ``s_axis_syn_tlast``
     - in
     - 1
     - set on the fifth beat of a packet
   * - ``m_axis_frm_tvalid``
     - out
     - 1
     - frame-update records, AXI4-Stream master
   * - ``m_axis_frm_tready``
     - in
     - 1
     -
   * - ``m_axis_frm_tdata``
     - out
     - 64
     - one record (see Frame-update records)
   * - ``m_axis_frm_tlast``
     - out
     - 1
     - set on every beat
   * - ``s_axi_prof_awvalid``
     - in
     - 1
     - profile write address
   * - ``s_axi_prof_awready``
     - out
     - 1
     -
   * - ``s_axi_prof_awid``
     - in
     - 4
     -
   * - ``s_axi_prof_awaddr``
     - in
     - 32
     - see Profile port
   * - ``s_axi_prof_awlen``
     - in
     - 8
     - beats in the burst minus one
   * - ``s_axi_prof_awsize``
     - in
     - 3
     - must be 3 (8 bytes)
   * - ``s_axi_prof_awburst``
     - in
     - 2
     - must be 1 (INCR)
   * - ``s_axi_prof_wvalid``
     - in
     - 1
     - profile write data
   * - ``s_axi_prof_wready``
     - out
     - 1
     -
   * - ``s_axi_prof_wdata``
     - in
     - 64
     - one image word
   * - ``s_axi_prof_wstrb``
     - in
     - 8
     - must be all ones for the beat to be written
   * - ``s_axi_prof_wlast``
     - in
     - 1
     - not checked, the burst length is taken from ``awlen``
   * - ``s_axi_prof_bvalid``
     - out
     - 1
     - write response
   * - ``s_axi_prof_bready``
     - in
     - 1
     -
   * - ``s_axi_prof_bid``
     - out
     - 4
     - ``awid`` of the burst
   * - ``s_axi_prof_bresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - registers, APB4 slave
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address (see Registers)
   * - ``s_apb_pwdata``
     - in
     - 32
     -
   * - ``s_apb_pstrb``
     - in
     - 4
     - must be all ones for a write
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_pready``
     - out
     - 1
     - high in every cycle out of reset, so there are no wait states
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, zero for a write or an access that gets ``PSLVERR``
   * - ``s_apb_pslverr``
     - out
     - 1
     -
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of the enabled bits of ``IRQ_STATUS``, one cycle later

Reset
-----

The block has one clock domain and one reset, so no part of it is reset
alone. The per-patch flush (``P_CTRL.flush``) is the only partial reset and is
described under Faults and flush.

While ``rst_ni`` is low, and until the internal reset is released at the
second rising edge of ``clk_i`` after ``rst_ni`` rises, every ready and valid
output is low and ``irq_o`` is low, so no port accepts or offers a transfer
while the logic behind it is in reset. The outputs then come up as follows,
counting rising edges after ``rst_ni`` rises. A testbench should release
``rst_ni`` away from a rising edge, because a release close to one can be
taken one edge later.

.. list-table::
   :header-rows: 1

   * - output
     - after reset
   * - ``s_axis_syn_tready``
     - high from edge 2
   * - ``s_axi_prof_awready``, ``s_apb_pready``
     - high from edge 3
   * - ``s_axi_prof_wready``
     - low until a burst has started
   * - ``s_axi_prof_bvalid``, ``m_axis_frm_tvalid``
     - low until a response or a record is ready
   * - ``irq_o``
     - low until an enabled cause is raised

A transfer offered in the first cycle in which its ready is high is accepted
normally. Reset has these effects on the state of the block.

* Every register takes its reset value (see Registers), and ``TIME`` counts
  from 0 in the first cycle after the internal reset is released.
* Every patch is ``DISABLED`` with expected round 0, and its pending and
  active profile selections are cleared.
* The ingress shares, detector memories, committed histories, engines,
  channels and the commit unit are emptied, so no record of a job from before
  the reset appears after it.
* Every profile slot is ``EMPTY``. The table contents are not cleared, and a
  slot must be loaded again before it is activated.
* A packet, burst, response or record in progress is abandoned. A packet
  whose remaining beats arrive after reset is judged from its first beat after
  reset, and is therefore malformed.

The masters of the profile and register ports must be reset with the block.
An APB transfer left open across the reset waits for ``pready`` and then
completes.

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
starts an implicit flush, after which the patch is ``DISABLED``. In ``ARMED``,
a packet with ``start`` is accepted, its round becomes the patch's start
boundary, and the expected round becomes its round plus one. The packet may
carry ``end`` as well. In ``RUNNING``, a packet without ``start`` whose round
equals the expected round is accepted and the expected round advances. A
packet with ``end`` moves the patch to ``ENDING``.

In ``ENDING`` a packet with ``start`` is accepted as the first round of the
next experiment, at any round number, even while the old experiment's final
job is still pending. The next experiment's rounds are stored behind the old
ones and its first window is issued only after the old experiment's final
record. Any other packet in ``ENDING`` is dropped and counted. The patch
returns to ``RUNNING`` with the new experiment at once.

Ingress events
~~~~~~~~~~~~~~

A packet is judged on its first beat, against the patch state that results
from every earlier packet and against the register settings of that cycle.
The checks below are made in order and the first that applies decides. The
packet's counters and fault take effect when its ``tlast`` is accepted.

.. list-table::
   :header-rows: 1

   * - check on the first beat
     - action
   * - ``patch`` not below ``CFG.patches``
     - beats dropped up to and including ``tlast``, global ``MALFORMED`` counted
   * - ``CTRL.enable`` or ``P_CTRL.enable`` clear, or the patch ``FAULTED`` or ``FLUSHING``
     - packet dropped, ``DROPS`` counted
   * - ``RUNNING``, packet with ``start``
     - packet dropped, ``DROPS`` counted
   * - ``RUNNING``, round equal to the expected round
     - packet accepted, ``ROUNDS`` counted
   * - ``RUNNING``, round ahead of the expected round (``round - expected`` modulo 2^16 in 1 to 32,768)
     - packet dropped, patch faulted with cause ``MISSING``
   * - ``RUNNING``, round behind the expected round (``expected - round`` modulo 2^16 in 1 to 32,767)
     - packet dropped, ``REPEATS`` and ``DROPS`` counted, nothing else changes
   * - ``ARMED`` or ``ENDING``, packet with ``start``
     - packet accepted, ``ROUNDS`` counted
   * - ``ARMED`` or ``ENDING``, packet without ``start``
     - packet dropped, ``DROPS`` counted

A packet that would be accepted is instead dropped, and the patch faulted
with cause ``SHARE``, when the patch's ingress share already holds two rounds
at its first beat. A round holds its place in the patch's share until the
detector former has taken its last beat, at least seven cycles after its own
last beat, and longer while other patches' rounds are ahead of it, because
the former takes the patches' rounds in turn. In the shipped configuration a
packet never faults ``SHARE`` when it starts at least 385 cycles after the
patch's packet two before it, whatever the other patches send.

A malformed packet (``tlast`` before the fifth beat, a sixth beat without
``tlast``, or ``tuser`` bits 21:0 changing inside the packet) is dropped up to
and including ``tlast``. Only ``DROPS`` of the first beat's patch is counted,
whatever else its first beat decided, except that a patch index out of range
still counts ``MALFORMED`` alone. A malformed packet changes no state but its
counter, so a well-formed packet after it is judged as if it had not come. A
packet whose patch's flush ends in any cycle from its first beat to its last
is dropped and counted nowhere.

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
     - for a fault record: 1 ``MISSING``, 2 ``SHARE``, 3 ``DET_FULL``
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
     - the record is late (see Deadline)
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

In a decision record ``fault_cause`` is zero. In a fault record ``fault`` is 1,
``fault_cause`` is 1 to 3 as in ``P_STATUS``, and ``latency``, ``iterations``,
``final``, ``late``, ``failed``, ``observables``, ``rounds`` and the reserved bits
are 0. Its ``first_round`` equals ``P_STATUS.expected`` while the patch is
``FAULTED``. For ``DET_FULL`` it can be one less, because a packet of the
patch whose first beat came before the fault can still be accepted.

A job whose reserved extra iterations are revoked (see the scheduling chapter)
gives a record with ``failed`` set and the iterations it ran, never fewer than
``ITER.guaranteed``.

The observables of a record are the parity, over every committed round ``s`` and
mechanism ``m``, of ``decision[s][m]`` and the mask bit of that round's profile
and phase for the observable. When a patch faults, exactly one fault record is
emitted for it, after every record already past the commit unit's checks,
unless a flush of the patch ends first (see Faults and flush), and no further
record of the patch appears until it is flushed.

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
(every patch of the shipped configuration receiving one round per
microsecond and committing at least four rounds a job, ``P_PERIOD`` set to
that period, ``ITER`` at its reset value, any syndrome density) with the frame
consumer always ready.

Profile port
------------

Profiles are written through the AXI4 write channels into four slots. Only
INCR bursts of 64-bit beats (``awsize`` 3, ``awaddr`` aligned to 8 bytes) are
taken. The address is checked when it is accepted. The burst starts after
every earlier burst has taken its last beat, and the slot is checked for use
in that cycle. A burst that fails a check takes its beats and writes none of
them. Otherwise every beat is written, except a beat whose ``wstrb`` is not
all ones, which is ignored. One B response is returned per burst, in burst
order, with ``bid`` equal to ``awid``. At most four started bursts can wait
for their responses to be taken, and a further burst waits to start until one
of them is taken.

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
     - byte offset, other values fail the burst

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
     - check, detector, mechanism and beat counts of the phase, and its continued beats
   * - 2 detectors
     - 0 to 5
     - 288
     - word ``3 d + w`` holds term ``4 w + j`` of detector ``d`` in bits ``16 j + 15 : 16 j``, for j = 0 to 3
   * - 3 beats
     - 0 to 5
     - 512
     - word ``64 b + l / 2`` holds lane ``l`` of beat ``b`` (0 to 7), even lanes in bits 31:0, beat 7 unused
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

A burst fails when ``awsize`` is not 3 or ``awburst`` is not INCR, when
address bits 31:22 or 2:0 are not zero, when a word it covers lies outside the
table (``index`` at or beyond the word count), when the phase field does not
fit the table, when the table kind is 6, or when the slot is in use. A slot is
in use while any patch selects it (the active or the pending selection) or any
round formed from it is not yet committed or flushed (see Requests that meet).
A successful write to any table of a slot returns the slot to ``LOADING`` and
makes it unselectable until it is activated again.

.. list-table::
   :header-rows: 1

   * - ``bresp``
     - outcome
   * - ``OKAY``
     - every beat was written, and for an activate word of 1 the load-time checks passed
   * - ``SLVERR``
     - the burst failed a check and wrote nothing, a beat with partial ``wstrb`` was ignored, or the load-time checks failed

Image words
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - slot header
     - 3:0
     - ``phases``, the phase count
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
     - 15:0
     - ``checks`` measured in the phase
   * - phase header
     - 31:16
     - ``detectors`` of the phase
   * - phase header
     - 47:32
     - ``mechanisms`` of the phase
   * - phase header
     - 55:48
     - ``beats`` of the phase
   * - phase header
     - ``56 + b`` for b = 0 to 7
     - ``continued``, set when the last check of beat ``b`` continues into beat ``b + 1``
   * - detector term (16 bits)
     - 8:0, 11:9, 12, 14:13, 15
     - ``check``, ``offset`` (rounds back), ``start_rule`` (0 drop, 1 disable), ``swap_rule`` (0 keep, 1 drop, 2 disable), ``valid``
   * - beat lane (32 bits)
     - 8:0, 11:9, 12, 13, 14, 22:16
     - ``mech``, ``back`` (rounds back), ``first`` (the lane starts a check), ``keep`` (the edge survives a swap boundary), ``valid``, ``det`` (the check's detector index)

Unused and reserved bits must be written as zero. The counts, lanes and
reaches of an image must keep to the limits given under Configuration, and
the load-time checks refuse an image that breaks them. A detector term of
round ``r`` with offset ``k`` reads check ``check`` of round ``r - k``. A beat
lane of a check of round ``r`` is an edge to mechanism ``mech`` of round
``r - back``.

The posteriors are held in 160 banks. Two valid lanes of one beat use the
same bank exactly when their bank keys ``(mech - 289 back) mod 160`` are
equal, in whichever window slot the beat is run, and no two valid lanes of a
beat may do so. A phase therefore needs at least as many beats as its busiest
bank has edges.

The beat table keeps room for 8 beats, but a phase may use only 7. Words of
beat 7 are accepted with ``OKAY`` and then dropped, and a phase header with a
beat count of 8 fails activation.

The valid lanes of a beat are lanes 0 to n - 1. Each check occupies
contiguous lanes that begin at a lane with ``first`` set and run up to the
next such lane or the last valid lane, and holds 1 to 12 lanes. A detector
must occupy at most one check in its phase.

A check may be split over two beats of a phase. When ``continued`` bit ``b``
is set, beat ``b`` has all 128 lanes valid and its last check continues at
lane 0 of beat ``b + 1``. That lane has ``first`` clear and the ``det`` of the
continued check, and the lanes of beat ``b + 1`` up to its next ``first``
lane belong to the same check. The 12-lane limit counts the lanes of both
beats. The last beat of a phase is never continued, and lane 0 of a valid
beat that does not follow a continued beat has ``first`` set.

Every beat, detector and prior word that the phase headers bring into use
must be written before activation, because the checks read them and
unwritten words hold no defined value.

Activation and load-time checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to the activate word of a slot that is not in use starts its
checks. The slot is ``CHECKING`` until every earlier table write has reached
every replica and the checks below have run over the slot's tables as they
stand. The B response of the activate write is returned only then, ``OKAY``
when the slot became ``ACTIVE`` and ``SLVERR`` when a check failed, in which
case the slot is left in ``LOADING`` and ``STORE_STATUS`` holds the error code.
Writing 0 returns an unused slot to ``EMPTY``, and the checks then take its
slot and phase headers as unwritten, so these must be written again before
the slot is activated (code 3 otherwise). While a slot's activation runs,
a burst to that slot and any other activate write wait to start until it has
ended.

.. list-table::
   :header-rows: 1

   * - code
     - failed check
   * - 1
     - two valid lanes of one beat map to one bank, that is ``(mech - 289 back) mod 160`` repeats
   * - 2
     - an index out of range: ``det`` at or beyond the phase's detectors, a lane's ``mech`` at or beyond the mechanisms of the phase it reads, or a term's ``check`` at or beyond the checks of the phase it reads
   * - 3
     - a phase count of 0 or above 6, or a beat count of a used phase of 0 or above 7
   * - 4
     - a term offset or lane ``back`` above the limit on reaching back
   * - 5
     - a lane layout fault: a valid lane after an invalid one, lane 0 of a valid beat without ``first`` (except after a continued beat), a check of more than 12 lanes over one or two beats, one detector in two checks of its phase, a ``continued`` bit set for the last beat or a beat past it, a continued beat with an invalid lane, or lane 0 after a continued beat that is invalid, has ``first`` set or carries another ``det``
   * - 6
     - a phase above its limits: more than 288 checks, 96 detectors or 288 mechanisms in its header, or more than 864 valid lanes over its beats

The checks cover the phases below the phase count, and in each phase the
detectors below its detector count and the beats below its beat count. The
phase that a term or lane reads is the profile's phase ``k`` steps earlier,
modulo the phase count. When several checks fail, the lowest code is reported,
with these exceptions. A phase count that fails code 3 stops every other
check, and the lanes of a phase whose beat count fails code 3 are not read. A
term whose offset is above the limit on reaching back is left out of the
``check`` index test, and a lane whose ``back`` is above it is left out of the
``mech`` index test and the bank test. The bank test covers every other
valid lane, including lanes whose edges a window later masks (at a start or
swap boundary, for example). It reduces the whole 9-bit ``mech`` field, so a
lane with ``mech`` of 288 or more whose key repeats is reported with code 1
rather than code 2.

A phase within the edge limit fits 7 beats by its lane count (864 edges over
128 lanes), so only its bank load can need more. A phase whose busiest bank
has more than 7 edges cannot be placed in 7 beats, so it is refused either
with code 3 (a beat count of 8, which the image has room for) or with code 1
(two edges of one bank in a beat).

Profile selection
~~~~~~~~~~~~~~~~~

``P_PROFILE`` holds a pending selection of slot, starting phase and effective
round for each patch. A write gets ``PSLVERR`` and changes nothing when its
slot is not ``ACTIVE``, or when its starting phase is at or beyond the slot's
phase count.

The pending selection takes effect at the first round of the patch that the
detector former processes after the write and that either carries ``start``
or lies at or after the effective round (``round - effective`` modulo 2^16
below 2^15). That round gets the starting phase and becomes the patch's
boundary. For an ``ARMED`` or ``DISABLED`` patch this is the next start round,
whatever the effective round. Software should write the selection at least one
round period ahead of the effective round. Later, the swap can land on a later
round, and which one is free. A start round with no pending selection keeps
the active slot and starts at the starting phase of the selection that made it
active. Without a swap, the phase advances by one per round, modulo the
profile's phase count.

Registers
---------

Registers are 32 bits wide at byte offsets on the APB4 port. The global
registers are followed by one block of 0x40 bytes per patch, at
``0x100 + 0x40 p`` for patch ``p``. A read or write of an unmapped address (a
reserved offset, a patch block at or beyond ``CFG.patches``, or an offset that
is not a multiple of 4), a write to a read-only register, or a write whose
``pstrb`` is not all ones gets ``PSLVERR``. A write that gets ``PSLVERR``
changes nothing. A write takes effect at the end of its access phase, and a
read returns the value before any update made in its access cycle. A
``P_PROFILE`` write is the exception. Its selection reaches the profile store
at the end of the setup phase, so that the access phase can return the
store's answer, and the register reads the new value from the end of the
access phase. Bits outside the fields below read as zero and are ignored on
write.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
   * - 0x000
     - ``ID``
     - RO
     - 0x4642_5044
   * - 0x004
     - ``CONFIG``
     - RO
     - the build's sizes, 0x0000_6488 shipped
   * - 0x008
     - ``CTRL``
     - RW
     - 0x0000_0001
   * - 0x00C
     - ``ITER``
     - RW
     - 0x0000_200C
   * - 0x010
     - ``TIME``
     - RO
     - 0
   * - 0x014
     - ``STORE_STATUS``
     - RO
     - 0
   * - 0x018
     - ``MALFORMED``
     - RO
     - 0
   * - 0x01C
     - ``STALE``
     - RO
     - 0
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
   * - 0x028 to 0x0FC
     - reserved
     -
     -
   * - ``0x100 + 0x40 p``
     - ``P_CTRL``
     - RW
     - 0x0000_0480 shipped
   * - ``+0x04``
     - ``P_PROFILE``
     - RW
     - 0
   * - ``+0x08``
     - ``P_ACTIVE``
     - RO
     - 0
   * - ``+0x0C``
     - ``P_PERIOD``
     - RW
     - 0x0000_0258
   * - ``+0x10``
     - ``P_STATUS``
     - RO
     - 0
   * - ``+0x14``
     - ``ROUNDS``
     - RO
     - 0
   * - ``+0x18``
     - ``JOBS``
     - RO
     - 0
   * - ``+0x1C``
     - ``COMMITS``
     - RO
     - 0
   * - ``+0x20``
     - ``DROPS``
     - RO
     - 0
   * - ``+0x24``
     - ``REPEATS``
     - RO
     - 0
   * - ``+0x28``
     - ``FAILURES``
     - RO
     - 0
   * - ``+0x2C``
     - ``LATE``
     - RO
     - 0
   * - ``+0x30``
     - ``MAX_LATENCY``
     - RO
     - 0
   * - ``+0x34``
     - ``FAULTS``
     - RO
     - 0
   * - ``+0x38``
     - ``P_WEIGHT``
     - RW
     - 0
   * - ``+0x3C``
     - ``P_OSD``
     - RW
     - 0

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - reset
     - meaning
   * - ``ID``
     - 31:0
     -
     - 0x4642_5044
     - block identifier
   * - ``CONFIG``
     - 3:0, 7:4, 11:8, 15:12
     - ``patches``, ``window_rounds``, ``engines``, ``msg_width``
     - build
     - the configuration of the build
   * - ``CTRL``
     - 0
     - ``enable``
     - 1
     - when clear, every round packet is dropped as for a disabled patch, and the patch states are kept
   * - ``ITER``
     - 5:0
     - ``guaranteed``
     - 12
     - iterations every job may run, 1 to ``maximum``
   * - ``ITER``
     - 13:8
     - ``maximum``
     - 32
     - iterations a job may run with extras, at most 32
   * - ``TIME``
     - 15:0
     -
     - 0
     - free-running stamp counter, one count per cycle
   * - ``STORE_STATUS``
     - ``2 k + 1 : 2 k``
     - slot ``k`` state
     - 0
     - 0 ``EMPTY``, 1 ``LOADING``, 2 ``CHECKING``, 3 ``ACTIVE``
   * - ``STORE_STATUS``
     - 11:8
     - error code
     - 0
     - code of the last activation, 0 when it passed
   * - ``STORE_STATUS``
     - 13:12
     - error slot
     - 0
     - slot of the last activation
   * - ``MALFORMED``
     - 31:0
     -
     - 0
     - packets dropped with a patch index out of range
   * - ``STALE``
     - 31:0
     -
     - 0
     - results discarded by the commit unit
   * - ``IRQ_STATUS``
     - 0, 1, 2
     - ``fault``, ``late``, ``store``
     - 0
     - set when a patch faults, a late record is emitted, or an activation fails, and cleared by a write of 1
   * - ``IRQ_ENABLE``
     - 0, 1, 2
     - ``fault``, ``late``, ``store``
     - 0
     - enables of the three causes
   * - ``P_CTRL``
     - 0
     - ``enable``
     - 0
     - patch enable (see Patch states)
   * - ``P_CTRL``
     - 7:4
     - ``W``
     - ``CFG.window_rounds``
     - window length
   * - ``P_CTRL``
     - 11:8
     - ``C``
     - ``CFG.window_rounds / 2``, rounded down
     - commit depth
   * - ``P_CTRL``
     - 16
     - ``flush``
     - 0
     - a write of 1 starts a flush, and the bit reads 1 until the flush ends
   * - ``P_PROFILE``
     - 1:0, 6:4, 31:16
     - ``slot``, ``phase``, ``effective round``
     - 0
     - the last accepted selection (see Profile selection)
   * - ``P_ACTIVE``
     - 1:0
     - ``slot``
     - 0
     - active slot
   * - ``P_ACTIVE``
     - 6:4
     - ``phase``
     - 0
     - phase of the last formed round
   * - ``P_ACTIVE``
     - 8
     - ``pending``
     - 0
     - a selection is pending
   * - ``P_ACTIVE``
     - 31:16
     - ``boundary``
     - 0
     - the patch's boundary round, its last start or swap round
   * - ``P_PERIOD``
     - 15:0
     -
     - 600
     - round period in cycles, 0 when unknown (see the scheduling chapter)
   * - ``P_STATUS``
     - 2:0
     - ``state``
     - 0
     - patch state code (see Patch states)
   * - ``P_STATUS``
     - 6:4
     - ``fault_cause``
     - 0
     - cause of the current fault, as in the record
   * - ``P_STATUS``
     - 31:16
     - ``expected``
     - 0
     - expected round
   * - ``ROUNDS``
     - 31:0
     -
     - 0
     - rounds accepted
   * - ``JOBS``
     - 31:0
     -
     - 0
     - jobs issued
   * - ``COMMITS``
     - 31:0
     -
     - 0
     - decision records emitted
   * - ``DROPS``
     - 31:0
     -
     - 0
     - packets dropped for the patch
   * - ``REPEATS``
     - 31:0
     -
     - 0
     - repeated rounds
   * - ``FAILURES``
     - 31:0
     -
     - 0
     - records with ``failed``
   * - ``LATE``
     - 31:0
     -
     - 0
     - records with ``late``
   * - ``MAX_LATENCY``
     - 15:0
     -
     - 0
     - largest ``latency`` of a decision record
   * - ``FAULTS``
     - 31:0
     -
     - 0
     - faults of the patch
   * - ``P_WEIGHT``
     - 5:0
     -
     - 0
     - extra-iteration credit added per job
   * - ``P_OSD``
     - 0
     - ``enable``
     - 0
     - the scheduler may reserve the ordered-statistics pass for the patch's jobs
   * - ``P_OSD``
     - 13:8
     - ``extras``
     - 0
     - most extra iterations reserved before the pass when the pass is reserved

The counters are 32 bits and stop at 0xFFFF_FFFF. The per-patch counters and
``MAX_LATENCY`` are cleared by reset and at the end of the patch's flush, and
``MALFORMED`` and ``STALE`` by reset only.

The ingress decides a packet's counts and fault when its ``tlast`` is accepted,
and they reach the registers one cycle later. A read returns the packet's
``ROUNDS``, ``DROPS``, ``REPEATS`` or ``MALFORMED`` count, and the ``FAULTS`` count
and ``fault_cause`` of its fault, from the second cycle after that ``tlast``,
while ``P_STATUS`` reads the new state from the first. For a ``DET_FULL`` fault,
``FAULTS`` reads the new count from the first cycle in which ``P_STATUS`` reads
``FAULTED``.

``COMMITS``, ``FAILURES`` and ``LATE`` count a record from the cycle in which it
is first offered on the frame port. ``MAX_LATENCY`` takes the record's
``latency`` one cycle later, so a read in the cycle in which the record is
first offered returns the maximum without it, and a read in any later cycle
includes it.

A write to ``ITER`` with ``guaranteed`` 0 or above ``maximum``, or with
``maximum`` above 32, gets ``PSLVERR`` and leaves ``ITER`` as it was. A
maximum above 32 is refused, not clamped. The top-level tests ``iter_fields``
and ``iter_limit`` check this rule (``make test-top``, see Top-level
testbench, Tests).

``P_OSD`` takes every value. With ``enable`` set, a job of the patch is placed
with the ordered-statistics pass when the scheduler's rules allow it (see the
scheduling chapter, Ordered-statistics pass), and then with at most
``extras`` extra iterations before it, fewer when the headroom of ``ITER`` or
the patch's credit is smaller. The pass takes credit from ``P_WEIGHT`` like
the extras, so a patch needs a weight of at least the pass's credit (7 at
``W = 8``) before the pass can be reserved. With ``enable`` clear, which is the
reset value, the patch's jobs are placed exactly as without the pass. The
register only sets what a placement may reserve. A job that is already placed
or stored keeps its reservation and its ``osd`` bit, whatever is written, and a
write never revokes a reserved pass. The engine does not yet run the pass, so a
reserved pass holds its engine's time without changing the record. Counters of
the passes run and of the passes that found no solution are not built, because
the engine reports no pass events.

``W`` and ``C`` may be changed only while the patch is ``DISABLED`` or
``ARMED``. A write that changes them in another state, or that breaks the
limits given under Jobs and windows, gets ``PSLVERR``. The reset values keep
those limits in every supported configuration. Setting ``enable`` needs a
pending or an active profile selection, otherwise ``PSLVERR``. A write of
``flush`` while a flush runs is ignored.

``P_STATUS`` reads the state against which the first beat of a round packet
of the patch is judged in the same cycle. It reads ``ARMED`` from the first
cycle after a write that sets ``enable`` on a ``DISABLED`` patch. From the
first cycle in which ``P_CTRL.flush`` reads 0 after a flush, it reads
``ARMED`` when ``P_CTRL.enable`` is set and ``DISABLED`` when it is clear, so
a start packet whose first beat arrives in that cycle is accepted by an
enabled patch. No packet of a patch is accepted in a cycle in which its
``P_STATUS`` reads ``DISABLED``. Note that a clear ``CTRL.enable`` drops every
packet without changing any state, so ``P_STATUS`` then reads the state that
would judge the packet if ``CTRL.enable`` were set.

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one address or
resource. The meetings of a flush with the patch's jobs and results are
described under Faults and flush.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a profile burst and a ``P_PROFILE`` write that selects the burst's slot
     - exactly one succeeds, and which one is free. The other gets ``SLVERR`` or ``PSLVERR`` and changes nothing
   * - two ``P_PROFILE`` writes of one patch
     - the second replaces the first if it has not yet taken effect. If the first takes effect in the cycle of the second write, the second stays pending
   * - a ``P_CTRL`` write that changes ``W`` or ``C`` and the arrival of the patch's start round in the same cycle
     - the write succeeds and the new values apply to the experiment that the round starts
   * - a write to ``ITER``, or to a patch's ``P_WEIGHT``, ``P_PERIOD`` or ``P_OSD``, and the jobs it applies to
     - a job whose window's last round arrives after the write uses the new value. An earlier job may use either value, which is free
   * - a ``P_OSD`` write and a job of the patch that is already placed or stored on an engine
     - the job keeps its reservation, its extras and the ``osd`` bit of its start. A reserved pass is ended only by a revocation, as after a fault or flush of the patch
   * - a ``P_CTRL`` write to a patch while it is ``FLUSHING``
     - a write that changes ``W`` or ``C`` gets ``PSLVERR`` and changes nothing. Otherwise ``enable`` takes the written value, a clear ``enable`` starts no second flush and ``flush`` is ignored. The value of ``enable`` when the flush ends decides between ``ARMED`` and ``DISABLED``
   * - a ``P_PROFILE``, ``P_PERIOD``, ``P_WEIGHT`` or ``P_OSD`` write to a patch while it is ``FLUSHING``
     - the write is checked and takes effect as in any other state, and the flush keeps it. An accepted ``P_PROFILE`` selection stays pending and takes effect at the patch's first start round after the flush
   * - any access to a patch in the first cycle after its flush ends
     - ``P_CTRL.flush`` reads 0, ``P_STATUS`` reads ``ARMED`` or ``DISABLED`` with ``expected`` and ``fault_cause`` 0, and every counter and ``MAX_LATENCY`` of the patch reads 0. ``P_ACTIVE`` keeps its ``slot`` and ``pending`` bits and reads ``phase`` and ``boundary`` 0. A write of ``W`` and ``C`` within their limits succeeds, and a write of ``flush`` starts a new flush
   * - a counter or ``MAX_LATENCY`` update of a patch and the end of the patch's flush
     - the flush ends in the last cycle in which ``P_CTRL.flush`` reads 1. A read in that cycle returns the value before the clear, and an update in that cycle is lost with the clear. Only the ``ROUNDS``, ``DROPS`` or ``REPEATS`` count of a packet whose ``tlast`` was accepted in the cycle before can fall in that cycle (see Registers for the cycle in which a count lands), and the clear removes it in any case. Every update from a result whose header was taken before the flush lands before the flush ends, and no update from before the flush lands after it
   * - a write of 1 to an ``IRQ_STATUS`` bit and a new event of that cause in the same cycle
     - the bit stays set and reads 1 in the next cycle, and ``irq_o`` stays high without a low cycle while the cause is enabled. A fault or late event falls in the cycle before ``FAULTS`` or ``LATE`` reads the new count, and a store event in the first cycle in which ``STORE_STATUS`` reads the failed slot as ``LOADING``
   * - a profile burst, or an activate write, to a slot that no patch selects while stored rounds, queued jobs or results of a patch were formed from it
     - the burst gets ``SLVERR`` and writes nothing, and the slot stays ``ACTIVE``. The rounds are decoded and their observables taken with the slot's tables as they were before the burst. The slot is free for a burst whose address is accepted from the cycle in which the record of the last such round is first offered, whether or not the record has been taken, or from the first cycle after the flush that removes the round ends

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
jobs.

Writing ``P_CTRL.flush`` moves the patch to ``FLUSHING``. The flush waits
until no job packet of the patch is waiting to be sent or partly sent, and
until the commit unit holds no result of the patch that has passed its
checks. A result is held from its header until its decisions have been handed
to the window manager and its record has been taken at the frame port, so
while the frame port is held the flush waits for any such result of the
patch. The flush then clears the patch's ingress share, check history,
detector memory, committed history and counters (the profile selection is
kept), advances its epoch (so any result of an older job is discarded) and
returns the patch to ``ARMED``, or to ``DISABLED`` when ``enable`` is clear.

A result that passes the commit unit's checks with a header taken in or
before the access cycle of the ``P_CTRL`` write that starts the flush is kept. Its decisions are handed
to the window manager and its record is delivered before the flush ends,
however long the gaps between the result's flits and however long the frame
port is held. A result whose header is taken after that cycle is discarded and
counted in ``STALE``.

A fault record does not hold the flush. One that is still waiting in the
commit unit when the flush ends is discarded with the rest, so a fault that
software flushes while the frame port is held can end without its record. One
that is already offered on the frame port stays offered unchanged, as the
stream protocol requires, and can be taken after the flush has ended, when
``P_STATUS`` already reads ``ARMED`` or ``DISABLED``. A fault of the patch after
the flush gives a record of its own behind it. No round, job or
result of the patch from before the flush changes any state after it, and no
flush or fault of one patch changes any state of another.

.. list-table::
   :header-rows: 1

   * - event
     - action
   * - commit later than the deadline
     - record with ``late``, ``LATE`` counted, interrupt cause
   * - job not converged within its iterations
     - record with ``failed`` and the last completed iteration's decision, ``FAILURES`` counted
   * - detector memory of the patch full (16 rounds stored)
     - the round, accepted and counted by the ingress, is dropped by the detector memory, and the patch is faulted with cause ``DET_FULL``
   * - result with a stale epoch, or for a faulted or flushing patch
     - result discarded, ``STALE`` counted
