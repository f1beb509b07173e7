Window manager
==============

``fbp_window_mgr`` stores the formed rounds of every patch, decides when a
patch's next job is ready, sends the job packets and keeps the committed
history that later jobs carry. Its behaviour at the block's ports follows the
sections on jobs and windows, faults and flush and the committed history in
the interface and algorithm chapters. This section describes the unit itself.

Storage
-------

Each patch has a circular detector memory of 16 round slots, described by a
head slot and a count of stored rounds. The detector and enable bits and the
round number of a slot are kept in one ``fbp_ram_1r1w`` of
``16 CFG.patches`` rows of 208 bits. The slot tag (profile, phase,
``since_start``, ``since_swap``), the end flag and the deadline (arrival stamp
plus 2,400) are kept in flops, because the request logic and the tag flit need
them without a memory read.

The committed history is a second ``fbp_ram_1r1w`` of ``6 CFG.patches`` rows of
288 decisions, used as a ring per patch. A write index and a count of valid
rows (0 to 6) are kept per patch. The count is cleared by a final commit and by
a flush, so rows from an earlier experiment read as zero.

Job requests
------------

The request of a patch is registered and recomputed every cycle from the
patch's state. The end flags of the first W stored slots are searched from the
head. If an end flag is found at offset ``k``, the job is final with ``k + 1``
rounds, all committed. Otherwise, if at least W rounds are stored, the job is
normal with W rounds and C committed. A request is raised only while the
patch has no job outstanding, is not halted and is not being flushed. A grant
marks the job outstanding and copies the request's length, committed rounds,
final flag and deadline into the patch's job registers, so rounds that arrive
later never change a granted job. The scheduler holds a raised request
until the job's entry time in its timetable, so a request can stay raised for
a few hundred cycles before its grant.

Because a new experiment can only follow an end round, the first W stored
slots without an end flag always belong to the current experiment, and a final
job never reaches past the end round. The next experiment's rounds wait in the
memory behind the old ones until the final result has been committed.

Packet sender
-------------

The sender is the submodule ``fbp_window_sender``. It has one packet stream
per engine, so packets of one wave to different engines leave side by side,
and one reader that is shared by all streams. It reads the job registers,
epoch, head, tags and history pointer and count of every patch from the
window manager and drives the read ports of both memories, which stay in
``fbp_window_mgr`` beside their write logic. It also computes
``packet_busy_o``.

Grants are queued in a FIFO of ``CFG.engines`` entries, in grant order. The
reader takes the entry at the head when it is idle and the stream of the
entry's engine holds no packet. In the cycle it takes an entry it issues the
first reads of the detector and history memories and loads the job registers
and the window's tags into that stream. It then reads one row of each memory
per cycle, ``max(W, 6)`` rows in all, and the rows are captured into the
stream's own window and history buffers. The reader takes the next entry in
the cycle after its last read, so it starts at most one job every
``max(W, 6)`` cycles.

Each stream offers a flit as soon as the rows that the flit covers have been
captured. The reads stay ahead of the flits, so a packet leaves at one flit
per cycle while its job channel is ready. Each stream holds its own output
register, so a stream that its engine does not take stalls only that
engine's packet.

.. list-table::
   :header-rows: 1

   * - timing, W = 8, channel ready, cycles after the grant cycle
     - first flit offered
     - last flit offered
   * - grants at least 8 cycles apart (the scheduler places jobs at least 9
       cycles apart)
     - 4
     - 31
   * - grants in consecutive cycles, the k-th job of the burst (k = 0 to 3)
     - 4 + 7k
     - 31 + 7k

The job channel adds ``CFG.job_stages`` cycles (4 in the shipped build). A
job placed by the scheduler therefore has its first flit at its engine 8
cycles after the grant and its last flit 35 cycles after it, which is the
load term ``CHARGE_LOAD`` of the charge, as long as the engine takes the
packet. A shorter window has fewer flits and ends earlier. The unit test
``window_mgr`` checks the figures of the table (``aligned_wave``). The
top-level checker ``fbp_load_check`` checks the first flit against
``CHARGE_LOAD - MAX_JOB_FLITS + 1`` cycles and the last against
``CHARGE_LOAD`` for every job of every top-level run.

A stream needs its own window, history and tag buffers and output register
(about 3,700 flops), so the sender holds ``CFG.engines`` copies of them.

Results
-------

The header flit of a result selects the patch. The decision flits are packed
into 288-bit rows through a 384-bit accumulator, and each complete row is
written at the patch's history write index. On the last flit the committed
rounds are freed, the outstanding job is cleared and the history count is
updated (cleared for a final result, in which case ``final_done_o`` pulses in
the next cycle). ``commit_ready_o`` is high whenever the unit is out of reset.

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
     - 1
     - clock and asynchronous active-low reset
   * - ``det_valid_i``, ``det_ready_o``, ``det_round_i``
     - in, out, in
     - ``fbp_det_round_t``
     - formed rounds; ready is high whenever the unit is out of reset
   * - ``patch_window_i``, ``patch_commit_i``
     - in
     - ``window_t`` per patch
     - W and C of each patch
   * - ``patch_halt_i``
     - in
     - 1 per patch
     - no request is raised and arriving rounds of the patch are dropped
   * - ``flush_i``
     - in
     - 1 per patch
     - clears the patch's memory, history and outstanding job and advances its epoch
   * - ``request_o``
     - out
     - ``fbp_job_request_t`` per patch
     - job request with deadline, final flag, window length and packet length in flits
   * - ``grant_i``
     - in
     - ``fbp_job_grant_t``
     - at most one grant per cycle, only for a patch whose request is valid
       and an engine below ``CFG.engines``
   * - ``job_valid_o``, ``job_ready_i``, ``job_flit_o``
     - out, in, out
     - ``fbp_job_flit_t`` per engine
     - one packet stream per engine, ``dest`` is the stream's engine
   * - ``commit_valid_i``, ``commit_ready_o``, ``commit_flit_i``
     - in, out, in
     - ``fbp_result_flit_t``
     - checked results from the commit unit
   * - ``epoch_o``
     - out
     - ``epoch_t`` per patch
     - current epoch, advanced by each flush
   * - ``packet_busy_o``
     - out
     - 1 per patch
     - a job of the patch is granted or its packet is partly sent
   * - ``outstanding_o``
     - out
     - 1 per patch
     - a job of the patch has been granted and its result not yet committed
   * - ``final_done_o``
     - out
     - 1 per patch
     - one-cycle pulse after a final result has been committed
   * - ``slot_busy_o``
     - out
     - 1 per profile slot
     - a stored round of the profile exists in some patch, from the cycle after the round is stored, and for up to two cycles after it is committed or flushed
   * - ``fault_o``
     - out
     - ``fbp_fault_event_t``
     - ``DET_FULL`` for a round that arrives while its patch holds 16 rounds
   * - ``count_job_o``
     - out
     - 1 per patch
     - one-cycle pulse per granted job

The type parameters ``det_round_t``, ``job_flit_t`` and ``result_flit_t``
default to the package types.

Rules for the neighbours
------------------------

The register unit must raise ``flush_i`` only while ``packet_busy_o`` of the
patch is low and the commit unit is not sending a result of the patch. The
scheduler grants an engine only after the engine has taken the whole packet
of its previous job, which follows from its rule on stored jobs. A grant for
an engine whose stream still holds a packet is kept in the FIFO until that
packet has left, and holds the grants behind it. A grant for an engine at or
above ``CFG.engines`` is dropped. A
round that meets a full memory is dropped in the same cycle as a commit that
frees slots, because the check uses the count before the commit. Results are
expected only for the outstanding job of a patch and with its current epoch,
which the assertions of the unit check.
