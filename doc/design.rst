Design
======

Check outcomes enter on the syndrome stream, are turned into detectors, are
gathered into sliding windows per patch and are decoded on whichever engine
the scheduler picks. Each job returns the decisions of the rounds it commits,
which become the frame-update record and the committed history that later
windows fold into their syndrome. Every unit runs on ``clk_i`` and is reset by
the synchronised ``rst_ni``. The types named here are defined once in
``fbp_pkg``.

The units whose handshake outputs must stay low in reset (``fbp_commit``,
``fbp_csr``, ``fbp_eb_buffer``, ``fbp_sched_store`` and ``fbp_top``) check it
with one simulation checker, ``fbp_reset_check``. Its check starts after the
first clock edge, because a synchronised reset that starts low has no falling
edge in simulation and the flops take it only at that edge.

.. code-block:: text

    s_axis_syn -> fbp_syn_ingress -> fbp_det_former -> fbp_window_mgr -> job net ==> fbp_engine 0..3
                                        ^                  ^      ^                     |    ^
    s_axi_prof -> fbp_sched_store ------+---- table net ---+------+--------------------------+
                                                           |      +-- fbp_fair_sched <-- sideband
    m_axis_frm <- fbp_commit <== result net <==================================== fbp_engine 0..3
    s_apb <-> fbp_csr -> every unit, irq_o

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - function
   * - ``fbp_syn_ingress``
     - syndrome stream slave, patch states, round tracking, ingress shares of two rounds per patch, arrival stamps
   * - ``fbp_det_former``
     - check history per patch, detector definitions, four detectors per cycle, boundary rules, profile and phase per round
   * - ``fbp_sched_store``
     - profile write slave, slot states, load-time checks, table writes to every replica, pending profile selections
   * - ``fbp_window_mgr``
     - detector memory of 16 rounds and committed history per patch, job requests, job packets, final jobs, epochs
   * - ``fbp_fair_sched``
     - timetable entry, deadlines, dispatch, occupancy counts, extra-iteration admission with arrival prediction, revocation, iteration budget sideband
   * - ``fbp_eb_*``
     - elastic buffers, channels, arbiter, fork and the job, table and result subnetworks
   * - ``fbp_engine``
     - one engine: ``fbp_graph_walker``, ``fbp_bp_engine`` and ``fbp_conv_ctrl``
   * - ``fbp_commit``
     - result checks, observable projection, frame-update records, decisions to the window manager
   * - ``fbp_csr``
     - registers, counters, patch control, fault containment and interrupts

Internal streams
----------------

Every internal stream is a valid/ready handshake. A sender holds valid and
the payload stable until ready, with one exception: when a patch is flushed,
the ingress withdraws the first beat of that patch's round if it is on offer
and not yet taken, and the detector former drops any round of the patch whose
first beat it took in or before the flush cycle. Packets are sequences of flits ending in a
flit with ``last`` set.

.. list-table::
   :header-rows: 1

   * - stream
     - payload
     - rule
   * - ingress to former
     - ``fbp_round_beat_t``
     - the five beats of one stored round in order, rounds of one patch in order, patches served round-robin
   * - former to window manager
     - ``fbp_det_round_t``
     - one transfer per formed round, in the order of arrival per patch
   * - window manager to job net
     - ``fbp_job_flit_t``
     - one packet stream per engine, ``dest`` the stream's engine
   * - job net to engine
     - ``fbp_job_flit_t``
     - per engine, a drain pulse per flit delivered goes back to the scheduler
   * - store to table net
     - ``fbp_table_flit_t``
     - forked to the former, every engine and the commit unit, in order
   * - engine to result net
     - ``fbp_result_flit_t``
     - merged by a round-robin arbiter that holds its grant from head to tail
   * - commit to window manager
     - ``fbp_result_flit_t``
     - only results that passed the epoch and fault checks

Job packet
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - flits
     - contents
   * - 0
     - ``fbp_job_header_t``: patch, epoch, window start round, W, committed rounds n, final, deadline
   * - 1
     - ``fbp_job_tags_t``: profile, phase, ``since_start`` and ``since_swap`` of each window slot
   * - 2 to ``1 + N``
     - syndrome, bit ``96 s + d`` of the concatenation is detector ``d`` of slot ``s``, ``N = ceil(96 W / 128)``
   * - ``2 + N`` to ``1 + 2 N``
     - enables, same layout
   * - last 14
     - committed history, bit ``288 h + m`` for ``h`` 0 (six rounds before the window) to 5 (the round before)

A job packet is ``job_flits(W)`` flits long, 28 at W = 8. The deadline is the
arrival stamp of the window's last round plus 2,400, modulo 2^16.

Result packet
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - flits
     - contents
   * - 0
     - ``fbp_result_header_t``: patch, epoch, window start, committed rounds n, final, iterations, converged, revoked, ``osd_found`` (the decision is the ordered-statistics pass's), ``osd_none`` (the pass ran to its end and found no solution, whatever the outcome), engine, deadline, profile and phase of each slot
   * - 1 to ``ceil(288 n / 128)``
     - decisions, bit ``288 s + m`` for committed slot ``s``

A final job can commit all eight rounds, so a result packet is at most 19
flits and an engine unloads at most 18 rows of 128 decisions.

Table flits
~~~~~~~~~~~

The store sends each accepted profile word as one ``fbp_table_flit_t`` with the
table kind, slot, phase, word index and data of the profile port's address map.
Every replica takes the kinds it needs and ignores the rest: the detector
former takes phase headers and detectors, each engine takes the slot header,
phase headers, beats and priors, and the commit unit takes phase headers and
observables. A replica writes its RAM only in cycles its reader leaves free and
holds ``ready`` low otherwise. A ``TABLE_FENCE`` flit carries a slot in its
``profile`` field. Each replica raises its ``fence_ack`` for one cycle when the
fence reaches it, which is after every earlier flit of the channel has been
written.

Patch control
~~~~~~~~~~~~~

The register unit owns each patch's ``enable``, W, C and flush request, and
its fault latch. It sends every unit a per-patch ``halt`` (faulted or
flushing) and a one-cycle ``flush`` pulse once the flush may proceed, that is
once the window manager reports no job packet of the patch partly sent and the
commit unit reports no result of the patch past its checks (see Commit unit). Units report
faults as ``fbp_fault_event_t`` and count events with one-cycle pulses.

The window manager holds the epochs and sends them to the commit unit. It
pulses ``final_done`` when a patch's final record has been committed, so the
ingress can return the patch to ``ARMED`` when no newer experiment started.

Scheduler sideband
~~~~~~~~~~~~~~~~~~

Each engine has a narrow pipelined sideband to the scheduler
(``fbp_sched_to_engine_t`` and ``fbp_engine_to_sched_t``). ``start`` carries
the guaranteed budget for the job the engine is about to receive,
``grant_extra`` grants one extra iteration and ``revoke`` ends the job at its
last completed iteration, or ends its ordered-statistics pass. ``osd`` on a
start reserves the pass for that job. The engine reports ``idle``, ``ending`` (its decision
is fixed and it is unloading), a pulse per completed iteration, the iteration
count and the patch.

Commit unit
-----------

``fbp_commit`` takes one result flit in every cycle. A result passes through
three stages: the header stage, which judges the result and reads the mask
words of each decision flit as the flit is taken, the decision stage, which
holds one flit, and the record register, which holds one record for the frame
port. The next result's header can be taken in the cycle in which the last
flit of the one before leaves the decision stage, so with the frame port
ready the records of results that arrive back to back leave one packet length
apart.

.. list-table:: A result of L flits taken without gaps, header taken in cycle t
   :header-rows: 1

   * - cycle
     - event
   * - t
     - header judged and stored
   * - t + k
     - decision flit k taken and the mask words that it covers read
   * - t + k + 1
     - flit k offered to the window manager, its observable parity added
   * - t + L
     - last flit transferred, record loaded, next header taken
   * - t + L + 1
     - record first offered on ``m_axis_frm``

A result is kept when, at its header, its patch index is in range, the patch
is neither halted nor flushed in that cycle, and the epoch is the patch's.
Any other result is discarded whole and counted in ``STALE``. Only kept
results reach the window manager, header first, and the header flit is sent
from the stored header.

A decision flit of 128 decisions covers four mask words of 32 mechanisms.
Because 288 is a multiple of 32, the words lie in at most two committed slots,
and four consecutive words fall in four of the nine mask RAMs. The unit
therefore reads every mask RAM once per flit, each at the row of the profile
and phase of the slot that its word falls in, and keeps a running word and
slot index instead of dividing the flit index. Words of slots past the
committed rounds are padding and are not counted.

The last flit of a result is offered to the window manager only while the
record register is empty, so the transfer of a result ends in the cycle in
which its record is loaded and the offer never depends on ``tready``. A
header is taken only while the record register is empty. A patch therefore
never has two records in the unit, and a held frame port stops the result
network at the next header without loss, duplication or reordering.

``holding_o`` of a patch is high while a kept result of the patch is in the
header stage after its header, is in the decision stage, or waits as a record
in the record register. The register unit's flush waits for it, so a flush
never overtakes a result that passed its checks. The header itself needs no
cover, because a header of a halted or flushed patch is discarded.

A fault record waits until no result is in the unit and then takes the record
register. While it waits, no header is taken, so it follows every record
already past the checks. A flush of the patch clears a fault record that has
not yet been loaded.

Memories
--------

Every RAM sits behind one of two wrappers. ``fbp_ram_1r1w`` has one read
port and one write port, and ``fbp_ram_1rw`` has one port that reads or
writes. Both read synchronously: the word appears one clock after the read
and holds until the next read, through idle and write cycles. A read of
``fbp_ram_1r1w`` in the cycle that writes the same address returns the old
word.

An array of 4,096 bits or less is built from flops. A larger array is tiled
in width and depth from the ASAP7 platform's macros, register files
(``fakeregfile``, one read and one write port) for ``fbp_ram_1r1w`` and
single-port RAMs (``fakeram``, no write mask) for ``fbp_ram_1rw``. The
wrapper takes the macro whose tiling has the least footprint, counting the 2
um placement halo around each tile, so a few large tiles win over many small
ones. The tiles of one depth row share an address and only the addressed row
is enabled. Where an array has several rows, a row select registered with
the read picks the read data, and select values past the last row read zero.
The padding bits of the last column are written as zero and never read. The
register files' write mask is tied high.

.. list-table:: Arrays of the shipped build (eight patches, four engines)
   :header-rows: 1

   * - array
     - wrapper
     - words x bits
     - copies
     - implementation
   * - engine messages (``fbp_bp_engine``)
     - 1r1w
     - 64 x 768
     - 1 an engine
     - 12 ``fakeregfile_64x64`` side by side
   * - walker beat tables (``fbp_graph_walker_table``)
     - 1r1w
     - 256 x 44
     - 64 an engine
     - 2 ``fakeregfile_128x64`` deep
   * - walker prior tables (``fbp_graph_walker_table``)
     - 1r1w
     - 32 x 60
     - 24 an engine
     - flops, 1,920 bits
   * - detector memory (``fbp_window_mgr``)
     - 1r1w
     - 128 x 208
     - 1
     - 4 ``fakeregfile_128x64`` side by side
   * - committed history (``fbp_window_mgr``)
     - 1r1w
     - 48 x 288
     - 1
     - 5 ``fakeregfile_64x64`` side by side
   * - check history (``fbp_det_former_history``)
     - 1r1w
     - 64 x 288
     - 1
     - 5 ``fakeregfile_64x64`` side by side
   * - detector definitions (``fbp_det_former_table``)
     - 1rw
     - 576 x 64
     - 12 banks
     - 5 ``fakeram7_128x64`` deep
   * - commit masks (``fbp_commit``)
     - 1r1w
     - 24 x 64
     - 9
     - flops, 1,536 bits
   * - ingress shares (``fbp_syn_ingress``)
     - 1r1w
     - 80 x 64
     - 1
     - 1 ``fakeregfile_128x64``
   * - lane check table (``fbp_sched_store_lanes``)
     - 1r1w
     - 12,288 x 42
     - 1
     - 96 ``fakeregfile_128x64`` deep
   * - term check table (``fbp_sched_store_check``)
     - 1r1w
     - 6,912 x 52
     - 1
     - 54 ``fakeregfile_128x64`` deep

The shipped build holds 679 ``fakeregfile_128x64``, 58 ``fakeregfile_64x64``
and 60 ``fakeram7_128x64``. The beat tables account for 512 of the register
files because each 64-bit table word has a RAM of its own, and the prior
tables are 46,080 bits of flops an engine for the same reason. Both follow
from the wrappers having no write mask.

The engine's memories are sized by the longest window of the build
(``CFG.window_rounds``, written ``W`` here) rather than by the package's eight
rounds. The message memory holds ``7 W`` rows, one for each beat a window
may have, each of the 160 posterior banks holds ``ceil(289 W / 160)`` entries
(the layout of the engine chapter) with their decision bits, and the walker
keeps its slot registers for ``W`` slots. The ports keep the package's widths,
and a build of a shorter window leaves the upper slots of its inputs unread.
The history rounds sit at negative entries of the same layout, so every bank
holds 11 entries of history whatever the window, and the beat and prior
tables hold whole profiles.

.. list-table:: Engine memories by the longest window
   :header-rows: 1

   * - ``W``
     - message rows
     - posterior entries a bank
   * - 8 (shipped)
     - 56
     - 15
   * - 5
     - 35
     - 10
   * - 2
     - 14
     - 4

The macros have a single timing view, which serves both corners of the
layout. The platform's register-file abstracts draw their M4 power stripes
within the corner and end-of-line spacing of the signal pins at the macro
edge, and the router cannot clear the violations that follow (314 of them
in the first layout of the ingress). The layout therefore reads copies of
these abstracts whose power stripes end 0.2 um from the edges
(``pnr/trim_macro_power.py``). Pins, blockages and timing are unchanged. Their simulation models are in ``dv/macros``, outside the shipped
file list. The unit tests, the top-level testbench and lint compile them
from ``dv/macros/sources.f``, and the synthesis check treats them as given
cells.

Layout
------

The block is laid out unit by unit from ``pnr/config.mk`` and the
constraints of ``syn/fbp_top.sdc``. The convergence control, the posterior
bank and the check tree are laid out whole. The walker and the
message-passing core are laid out at a quarter of the lanes and a two-round
window, through the builds ``fbp_graph_walker_small`` and
``fbp_bp_engine_small`` in ``dv/lint``, which set the modules' ``LANE_COUNT``
parameter to 32, ``BANK_COUNT`` to 40 and ``CFG.window_rounds`` to 2.
``LANE_COUNT`` and ``BANK_COUNT`` default to the package's 128 lanes and 160
banks. A build of fewer lanes keeps the table words of the package and stores
only its own columns, and it cannot decode the shipped profiles, whose beats
are packed for 160 banks, so it serves layout only.

The engine's units have thousands of ports on small cores (3,962 on the
convergence control), more than the pin layers hold at every second track,
so these units place their pins on every track (``PLACE_PINS_ARGS``).

Reset
~~~~~

The top's ``rst_ni`` is asserted asynchronously and released through the two
stages of ``fbp_reset_sync``, so the constraints make it a false path at the
top (``fbp_top`` and its size builds ``fbp_top_*``) and nowhere else. The
synchroniser's output is a synchronous net. It leaves the last stage's
register on a clock edge and drives every asynchronous clear of the block
through a buffer tree, which layout builds as for any net of high fanout, so
each clear has a recovery and a removal check of a single-cycle path. It is
also read as data: the ingress drives ``tready`` from it, and the window
manager drives ``det_ready`` and ``commit_ready`` from it, which gate the
writes of the detector memory and of the committed history.

A unit laid out alone receives that net on its ``rst_ni`` port, so the port
takes the maximum and minimum input delays of the other data ports. The
layout then checks recovery and removal at every clear and times the data
uses like any other path. The layout check fails a unit whose report shows no
recovery or no removal check at a corner.

