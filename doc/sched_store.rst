Schedule store
==============

``fbp_sched_store`` is the slave of the profile write port. It checks each
burst, forwards every accepted profile word to the table network, keeps the
state of the four profile slots, runs the load-time checks when a slot is
activated and holds the pending profile selection of every patch. For the
checks it keeps its own copy of the slot headers, phase headers, beat lanes
and detector terms of every slot.

The module is split in three files. ``fbp_sched_store`` holds the AXI front
end, the table flit output, the slot states, the write responses and the
selections. ``fbp_sched_store_check`` holds the headers, the term copy and
the scan that runs the checks. Its submodule ``fbp_sched_store_lanes`` holds
the copy of the beat lanes and the three lane stages.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - function
   * - ``axi_req_i``, ``axi_rsp_o``
     - in, out
     - ``axi_req_t``, ``axi_rsp_t``
     - profile port, AXI4 write channels AW, W and B
   * - ``table_valid_o``, ``table_ready_i``, ``table_flit_o``
     - out, in, out
     - ``logic``, ``logic``, ``fbp_table_flit_t``
     - accepted profile words and fences, to the table network
   * - ``fence_ack_i``
     - in
     - ``REPLICAS`` bits
     - one-cycle pulse from each replica when a fence reached it
   * - ``sel_write_valid_i``, ``sel_write_patch_i``, ``sel_write_profile_i``, ``sel_write_phase_i``, ``sel_write_round_i``
     - in
     - ``logic``, ``patch_t``, ``profile_t``, ``phase_t``, ``round_t``
     - ``P_PROFILE`` write from the register unit
   * - ``sel_write_done_o``, ``sel_write_ok_o``
     - out
     - ``logic``
     - one cycle after the write, done pulses and ok says it was taken
   * - ``pending_valid_o``, ``pending_profile_o``, ``pending_phase_o``, ``pending_round_o``
     - out
     - per patch
     - pending selection, to the detector former
   * - ``select_taken_i``
     - in
     - per patch
     - pulse from the former, the cycle after it applied the pending selection
   * - ``active_valid_i``, ``active_profile_i``
     - in
     - per patch
     - active selection of the former
   * - ``slot_busy_i``
     - in
     - one bit per slot
     - a stored round, job or result uses the slot
   * - ``slot_state_o``, ``error_code_o``, ``error_slot_o``
     - out
     - ``fbp_slot_state_e``, 4 bits, ``profile_t``
     - slot states and the last check failure, for ``STORE_STATUS``
   * - ``slot_phases_o``
     - out
     - 4 bits per slot
     - phase count of each slot's header, zero when no header was written since reset or since the slot was emptied

``axi_req_t`` and ``axi_rsp_t`` default to ``fbp_axi_w_req_t`` and
``fbp_axi_w_rsp_t``. ``REPLICAS`` defaults to ``CFG.engines + 2`` (the
detector former, every engine and the commit unit). Per-patch ports are packed
arrays of ``CFG.patches`` entries.

Bursts
------

An address is taken into a holding register when ``awready`` is high, and the
address, size and burst checks of the interface chapter are made in that
cycle. The burst starts when the previous burst has taken its last beat and a
write response entry is free. In the cycle a burst starts, the slot-in-use
test is made against the pending selections, the active selections of the
former and ``slot_busy_i``, and a response entry is allocated. ``awready`` is
registered, so a new address can be taken every second cycle.

A started burst takes one beat per cycle. A refused burst takes its beats and
writes nothing. In an accepted burst a beat with ``wstrb`` all ones is written
and sent as one table flit, and any other beat is dropped and marks the
response ``SLVERR``. The burst length comes from ``awlen``, and ``wlast`` is
only checked by an assertion. Table flits leave through a two-entry buffer
whose ready is registered, so ``wready`` does not depend on ``table_ready_i``
in the same cycle. The first successful table write moves the slot to
``LOADING``.

The beat table has room for 8 beats, of which a phase may use 7. Words of
beat 7 (index 448 to 511) are written like any other word, so they move the
slot to ``LOADING`` and get ``OKAY``, but they are neither sent as table flits
nor copied for the checks. A phase header with 8 beats is refused only at
activation.

Write responses are held in a queue of four entries in burst order. An entry
is returned when its burst has taken every beat, and for an activation when
the activation has finished.

Activation
----------

An accepted beat of the activate word with bit 0 set moves the slot to
``CHECKING``. It sends a ``TABLE_FENCE`` flit with the slot in ``profile``,
phase 7, index 0 and zero data in place of the word, and starts the scan. The
slot becomes ``ACTIVE``, or ``LOADING`` with the code in ``error_code_o`` and
the slot in ``error_slot_o``, once the scan is done and every replica has
pulsed ``fence_ack_i`` since the fence was sent. The response of the activate
write is ``OKAY`` or ``SLVERR`` accordingly. The error outputs describe the
last activation, so an activation that passes sets the code to 0 and its own
slot. Reset clears them.

A beat with bit 0 clear moves the slot to ``EMPTY`` and forgets its headers,
so a later activation without new headers fails with code 3. No flit is sent
for it.

While an activation runs, a burst for its slot and any further activate word
wait in the holding register before their start, so the scan sees the tables
as the activate write found them. Bursts for other slots start, write and
queue their responses behind the activation.

Load-time checks
----------------

The table copy keeps the phase count of each slot, and the four counts and
the ``continued`` field of each phase header, in flops. A header that was not
written since reset, or since the slot was emptied, reads as zero. Beat lanes and detector terms are kept in
two RAMs behind ``fbp_ram_1r1w``, with only the fields the checks read.

.. list-table::
   :header-rows: 1

   * - storage
     - size
   * - beat lanes
     - 10,752 rows of two 21-bit lanes (4 slots, 6 phases, 448 words)
   * - detector terms
     - 6,912 rows of four 13-bit terms (4 slots, 6 phases, 288 words)
   * - headers
     - 24 x 63 and 4 x 4 bits of flops

The scan first reads the phase count. A count of 0 or above 6 ends the scan
with code 3. Otherwise the headers of the phases below the count are judged
at once from the flops: a beat count of 0 or above 7 gives code 3 and that
phase's beats are skipped, a check, detector or mechanism count above 288, 96
or 288 gives code 6, and a ``continued`` bit at or above the beat count minus
one gives code 5. Two pipelined scanners then run at once. The lane scanner
reads one word, that is two lanes, per cycle over every beat below the beat
count of every phase. The term scanner reads one word of four terms per cycle
over words 0 to ``3 d - 1`` of every phase, with ``d`` the detector count
clamped to 96. The lane RAM is read at row ``448 g + word`` and the term RAM
at row ``288 g + word``, with ``g = 6 slot + phase``. A scan takes the longer
scanner's word count plus 6 cycles when the lanes are longer, and plus 5 when
the terms are. The shipped 12x18 honeycomb profile (6 phases of 7 beats) takes
2,694 cycles, and its 8-beat image, whose lanes are not read, takes 1,301
(``make test-sched_store``).

Only valid lanes and valid terms are checked. A lane or term that reaches more
than six rounds back gives code 4 and takes no part in the bank and range
checks. The phase a lane or term reads is found by subtracting its offset
modulo the phase count. A 128-bit mask per phase records the detectors of the
checks begun so far (``det`` of each valid lane with ``first``), and a check
whose detector is already set gives code 5.

The lane scanner runs in three stages after the RAM read. The bank test
compares bank keys ``(mech - 289 back) mod 160``, which match for two lanes
exactly when they share a bank in any window slot. The key is formed in stage
2 without a divider.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - the phase each lane reads, from the RAM output
   * - 2
     - ``mech mod 160`` by comparing the 9-bit field with 160, 320 and 480 and subtracting, then subtraction of the lookback's bank move ``289 back mod 160`` (0, 129, 98, 67, 36, 5 and 134 for ``back`` 0 to 6), adding 160 to a negative difference
   * - 3
     - range, layout and bank checks, with a 160-bit mask per beat of the keys of its valid lanes, where a lane whose key is already set gives code 1

A word's faults reach the fault flops four cycles after its read address. The
key mask is cleared after the last word of each beat rather than at its first
word, so the clear does not lie on the path through the key select. Stage 1
holds no key logic, because the RAM's row select already takes most of that
cycle. In the unit timing run (``make synth-unit
SYNTH_TOP=fbp_sched_store_check``) every lane stage has at least 377 ps of
slack against 1,667 ps, with 740 ps at the key flops and 286 ps at the fault
flops. The same report gives the scan word counters (``lane_word_q``,
``term_word_q``) negative slack, because it reads the netlist as written and
one inverter there drives about 86 loads unbuffered. The run's own estimate,
which buffers such nets, meets the clock for the whole unit with 3 ps to
spare.

The lane scanner carries four values from one word to the next: the gap flag
(an invalid lane seen in the beat), the run length of the open check, the
``det`` of the last lane with ``first``, and the count of valid lanes in the
phase. Above 864 valid lanes gives code 6. At the first word of a beat that
follows a continued beat, the run length is kept rather than cleared and lane
0 must be valid, without ``first`` and with the kept ``det``. At the last word
of a continued beat, lane 127 must be valid, which with the gap rule makes
the beat full. The flags of the beat and of the beat before it are taken from
the header flops when the word is read and travel down the pipeline with it.
A beat without valid lanes is allowed unless it follows a continued beat.

Profile selection
-----------------

A selection write is taken when the patch index is below ``CFG.patches`` and
the slot is ``ACTIVE`` and not written by a started burst. A burst that
starts in the same cycle as a selection write for its slot wins, and the
selection is refused. A selection taken one cycle earlier makes the slot in
use, so the burst is refused. A taken selection replaces the patch's pending
selection.

The store does not compare the starting phase with the slot's phase count.
The register unit makes that test against ``slot_phases_o`` in the setup phase
and sends no selection write when the phase is at or past the count, so the
``P_PROFILE`` write gets ``PSLVERR``. The count of an ``ACTIVE`` slot lies in
1 to 6, because the slot header cannot change without the slot leaving
``ACTIVE`` in the same cycle.

``select_taken_i`` clears the pending selection, except the cycle after a new
selection was taken for that patch, because the pulse answers the selection
that the former saw a cycle earlier. A selection written in the same cycle as
the pulse also stays pending.

Reset
-----

Reset clears the holding register, the current burst, the response queue,
the flit buffer, the activation, every slot state (``EMPTY``), the header
copy and every pending selection. ``awready``, ``wready`` and ``bvalid`` are
low while ``rst_ni`` is low, and ``awready`` rises in the second cycle after
it. The RAMs keep their contents, and software must reload a slot before it
activates it again.

Verification
------------

The unit test ``dv/unit/sched_store`` drives bursts of random length with
random gaps on AW and W, random ``bready`` and ``table_ready_i``, and fence
acknowledges after random delays. A model in the testbench applies every
burst in order to its own image of the slots and predicts each response,
table flit, slot state, error code, phase count and pending selection. Its
load-time check is a direct loop over the image. Each of these faults, put
into a copy of the check's RTL, fails the test at seeds 1 and 2: the key
without its wrap, without the top compare of ``mech mod 160``, computed by the
former rule ``(mech - 33 back) mod 128`` or with its top bit dropped, a beat
limit of 8, and a key mask never cleared.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``reset_first_cycle``
     - an address offered in the first cycle after reset
   * - ``load_all``
     - random images that pass, some of their full beats continued into the next, loaded into four slots and activated
   * - ``refused_bursts``
     - address bits, byte offset, phase 6, phases that do not fit, table 6, first or last word beyond the table, ``awsize``, FIXED and WRAP
   * - ``partial_strobe``
     - partial ``wstrb`` in a data burst and on the activate word
   * - ``selection``
     - selection of a slot that is not active and of a patch out of range, slots in use by a pending selection, an active selection and ``slot_busy_i``, ``select_taken_i`` before and after a new selection, activation of an emptied slot
   * - ``bank_collision``
     - pairs against mech 0 at back 0: mech 160 and mech 129 at back 1 (code 1), mech 128 and mech 33 at back 1 (accepted), the colliding ``mech`` at every ``back`` with the keys on either side, the same against mech 159 (key 159, whose difference wraps), ``mech`` 320 and 480 (code 1) and 481 (code 2), and full beats of 128 lanes over keys 0 to 127 and over keys 0 to 63 with 96 to 159, each with a collision between the last lanes
   * - ``check_codes``
     - crafted images for codes 2 to 5, with a near miss for each, one detector in two checks of a phase (in one beat and across beats) and in two phases, and two failing checks at once, each failure followed by an activation that passes and clears the code
   * - ``split_checks``
     - a check split over two beats at 11, 12 and 13 lanes in all, ``continued`` on the last beat, past the beat count, on the wrong beat and missing, a continued beat of 127 lanes, and lane 0 after a continued beat with ``first`` set, another ``det`` or invalid
   * - ``limits``
     - an image at every limit in two phases (288 checks, 96 detectors, 288 mechanisms, 864 lanes in 7 beats with a split check at every beat boundary and keys 0 to 127 once a beat), then one more check, detector, mechanism, lane or beat, and eight edges of one bank in 7 beats (code 1) and in 8 beats, the eighth written to beat 7 (code 0 with a beat count of 7, code 3 with 8)
   * - ``late_ack``
     - one replica acknowledges the fence after the scan has ended, with bursts for another slot and the same slot queued behind
   * - ``race``
     - a selection write offered 0 to 7 cycles after a one- or three-beat burst of the same slot was queued
   * - ``random``
     - 40 rounds of 40 random bursts with random slots in use, faults, activations and deactivations
   * - ``reset_mid_burst``
     - reset asserted between clock edges in a 200-beat burst, then an address in the first cycle after reset
   * - ``profiles``
     - the stored 12x18 honeycomb image compiled for 8 beats a slice (code 3) and for 7 (code 0), loaded from the files named in the test's ``plusargs``
