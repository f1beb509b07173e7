Design
======

Check outcomes enter on the syndrome stream, are turned into detectors, are
gathered into sliding windows per patch and are decoded on whichever engine
the scheduler picks. Each job returns the decisions of the rounds it commits,
which become the frame-update record and the committed history that later
windows fold into their syndrome. Every unit runs on ``clk_i`` and is reset by
the synchronised ``rst_ni``. The types named here are defined once in
``fbp_pkg``.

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
     - deadlines, dispatch, occupancy counts, iteration budget sideband
   * - ``fbp_eb_*``
     - elastic buffers, channels, router, arbiter, fork and the job, table and result subnetworks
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
     - one job packet at a time, ``dest`` the engine from the grant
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
     - ``fbp_result_header_t``: patch, epoch, window start, committed rounds n, final, iterations, converged, revoked, engine, deadline, profile and phase of each slot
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
commit unit reports no result of the patch past its checks. Units report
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
last completed iteration. The engine reports ``idle``, ``ending`` (its decision
is fixed and it is unloading), a pulse per completed iteration, the iteration
count and the patch.
