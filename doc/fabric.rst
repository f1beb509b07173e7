Elastic fabric
==============

The window manager, the schedule store, the engines and the commit unit sit
far apart on the die, so they are linked by channels of two-slot elastic
buffers. A channel is a distributed FIFO: every buffer holds up to two flits
and passes one flit per cycle under a valid/ready handshake, so the pipeline
flops that the wire length calls for also serve as the network's storage
(*Elastic Buffer Flow Control for On-chip Networks*, sections "The Idea" and
"How Elastic Buffer Channels Work"). The buffers here are built from flops,
not from latches with separate enables. There are no allocators and no
credits. Three physically separate subnetworks carry job, table and result
traffic, so no class can block another (same document, section "Deadlock
Avoidance").

Every module runs on ``clk_i`` with the asynchronous active-low reset
``rst_ni``. A sender holds valid and the flit stable until ready, and a
packet is a run of flits that ends with ``last`` set. The generic modules take
the flit as ``parameter type flit_t``. The subnetworks take ``fbp_cfg_t CFG``.

Elastic buffer
--------------

``fbp_eb_buffer`` holds a head slot, which drives the output, and a spare
slot. A flit that arrives while the head is free or leaving goes straight to
the head. A flit that arrives while the head is stalled goes to the spare,
which moves up to the head when the head leaves. ``in_ready_o`` is a flop that
is set while the spare is empty, so there is no combinational path from
``out_ready_i`` to ``in_ready_o``. With the consumer always ready the spare is
never used and the buffer passes one flit per cycle.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - function
   * - ``in_valid_i``, ``in_ready_o``, ``in_flit_i``
     - in, out, in
     - ``logic``, ``logic``, ``flit_t``
     - upstream handshake
   * - ``out_valid_o``, ``out_ready_i``, ``out_flit_o``
     - out, in, out
     - ``logic``, ``logic``, ``flit_t``
     - downstream handshake, all three driven from flops

A flit accepted at one clock edge is offered at the output from the next
cycle, so a buffer adds one cycle of latency. While ``rst_ni`` is low the
buffer is empty and ``in_ready_o`` and ``out_valid_o`` are low.
``in_ready_o`` rises at the first clock edge after reset is released, so a
flit offered in the first cycle after reset is taken in the second.

Channel
-------

``fbp_eb_channel`` chains ``STAGES`` buffers (at least one). It has the ports
of the buffer plus ``drain_o``, which is high in every cycle in which a flit
leaves the far end (``out_valid_o && out_ready_i``). A channel holds at most
``2 * STAGES`` flits, has a latency of ``STAGES`` cycles when empty and passes
one flit per cycle. After ``out_ready_i`` has been high for ``STAGES``
consecutive cycles, ``in_ready_o`` is high.

Arbiter
-------

``fbp_eb_arbiter`` merges ``INPUTS`` inputs onto one output. It is a
round-robin arbiter for one output, in place of a switch allocator (same
document, section "Use EB Flow-Control Through the Router"). Once a head flit
has passed, the grant stays with its input until that packet's tail has
passed. After each tail the search starts at the input after the one that
sent the packet, so an input that waits with a head flit is served after at
most ``INPUTS - 1`` other packets. The choice is also kept while an offered
flit waits for ``out_ready_i``, so the output obeys the handshake even when
another input raises valid meanwhile. The arbiter holds no flits and adds no
latency. ``out_source_o`` names the input whose flit is on the output.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - function
   * - ``in_valid_i``, ``in_ready_o``, ``in_flit_i``, ``in_last_i``
     - in, out, in, in
     - ``[INPUTS-1:0]`` of ``logic``, ``logic``, ``flit_t``, ``logic``
     - one handshake and tail flag per input
   * - ``out_valid_o``, ``out_ready_i``, ``out_flit_o``
     - out, in, out
     - ``logic``, ``logic``, ``flit_t``
     - output handshake
   * - ``out_source_o``
     - out
     - ``logic [INDEX_W-1:0]``
     - granted input

Fork
----

``fbp_eb_fork`` copies every input flit to ``OUTPUTS`` outputs exactly once.
Each output has its own elastic buffer and a taken bit. An output takes the
offered flit when its buffer is ready and sets its taken bit, and the input
handshake completes in the cycle in which every output has taken the flit,
which clears the taken bits. A stalled output therefore holds the others back
only once its own buffer and the channel behind it are full. The fork adds
one cycle of latency.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - function
   * - ``in_valid_i``, ``in_ready_o``, ``in_flit_i``
     - in, out, in
     - ``logic``, ``logic``, ``flit_t``
     - input handshake
   * - ``out_valid_o``, ``out_ready_i``, ``out_flit_o``
     - out, in, out
     - ``[OUTPUTS-1:0]`` of ``logic``, ``logic``, ``flit_t``
     - one handshake per output

Subnetworks
-----------

The subnetwork ports are sized by ``fbp_pkg::MAX_ENGINES``, so their width is
the same in every configuration. Ports of engines at or above ``CFG.engines``
are tied off: their valid, ready, flit and drain outputs are zero and their
inputs are ignored.

``fbp_eb_job_net`` takes one packet stream per engine from the window
manager, and each stream enters its own channel of ``CFG.job_stages`` stages,
so packets to different engines travel side by side and a stalled engine
holds back only its own stream. Each channel's ``drain_o`` is brought out as
``drain_o[e]`` for the scheduler's occupancy count. The input ready of an
absent engine is low, so a flit offered there is never taken.

``fbp_eb_table_net`` forks every table flit from the schedule store into
``CFG.engines + 2`` channels of ``CFG.table_stages`` stages: one per walker
replica, one to the detector former and one to the commit unit. Each sink
receives every flit once and in order.

``fbp_eb_result_net`` takes one channel of ``CFG.result_stages`` stages per
engine into the arbiter, followed by one elastic buffer, so the commit unit's
ready never reaches the arbiter's grant logic in the same cycle. The
subnetwork writes the number of the engine port into the ``source`` field of
every flit, so the commit unit can trust it whatever the engine sent there.

.. list-table::
   :header-rows: 1

   * - subnetwork
     - flit
     - bits
     - stages (shipped)
     - latency, cycles
     - flits held per path
   * - job
     - ``fbp_job_flit_t``
     - 131
     - ``job_stages`` (4)
     - ``job_stages``
     - ``2 * job_stages``
   * - table
     - ``fbp_table_flit_t``
     - 83
     - ``table_stages`` (4)
     - ``table_stages + 1``
     - ``2 * table_stages + 2``
   * - result
     - ``fbp_result_flit_t``
     - 131
     - ``result_stages`` (4)
     - ``result_stages + 1``
     - ``2 * result_stages`` per engine, 2 after the arbiter

Latency is counted from the clock edge that accepts a flit at the input to
the first cycle in which it is offered at the output, with every buffer on
the path empty. Each path passes one flit per cycle.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - function
   * - ``job_valid_i``, ``job_ready_o``, ``job_flit_i``
     - in, out, in
     - ``[MAX_ENGINES-1:0]`` of ``logic``, ``logic``, ``fbp_job_flit_t``
     - job net, one stream per engine from the window manager
   * - ``engine_valid_o``, ``engine_ready_i``, ``engine_flit_o``
     - out, in, out
     - ``[MAX_ENGINES-1:0]`` of ``logic``, ``logic``, ``fbp_job_flit_t``
     - job net, to each engine
   * - ``drain_o``
     - out
     - ``logic [MAX_ENGINES-1:0]``
     - job net, a flit left channel ``e`` in this cycle
   * - ``store_valid_i``, ``store_ready_o``, ``store_flit_i``
     - in, out, in
     - ``logic``, ``logic``, ``fbp_table_flit_t``
     - table net, from the schedule store
   * - ``walker_valid_o``, ``walker_ready_i``, ``walker_flit_o``
     - out, in, out
     - ``[MAX_ENGINES-1:0]`` of ``logic``, ``logic``, ``fbp_table_flit_t``
     - table net, to each walker replica
   * - ``former_valid_o``, ``former_ready_i``, ``former_flit_o``
     - out, in, out
     - ``logic``, ``logic``, ``fbp_table_flit_t``
     - table net, to the detector former
   * - ``commit_valid_o``, ``commit_ready_i``, ``commit_flit_o``
     - out, in, out
     - ``logic``, ``logic``, ``fbp_table_flit_t``
     - table net, to the commit unit
   * - ``engine_valid_i``, ``engine_ready_o``, ``engine_flit_i``
     - in, out, in
     - ``[MAX_ENGINES-1:0]`` of ``logic``, ``logic``, ``fbp_result_flit_t``
     - result net, from each engine
   * - ``commit_valid_o``, ``commit_ready_i``, ``commit_flit_o``
     - out, in, out
     - ``logic``, ``logic``, ``fbp_result_flit_t``
     - result net, to the commit unit

Reset
-----

While ``rst_ni`` is low every buffer is empty, the arbiter forgets
any packet in progress and the fork clears its taken bits. Every ready and
valid at a subnetwork port is low during reset, and input readies rise at the
first clock edge after reset is released. Flits in flight at reset are lost,
so the units on both sides must be reset together.

Verification
------------

The proofs run at small sizes with SymbiYosys (``make formal``) and are
unbounded (property-directed reachability). Each proved property is also
written as a concurrent assertion in the same checker module, which the unit
testbenches bind to every channel and arbiter in simulation.

.. list-table::
   :header-rows: 1

   * - proof
     - size
     - properties
   * - ``eb_channel``
     - 2 stages, 8-bit flits, reset at any cycle
     - the n-th flit delivered is the n-th flit accepted, for a symbolic n (no loss, duplication or reordering), at most 4 flits held, ``drain_o`` equals the output handshake, the front flit reaches the output within ``STAGES - 1`` cycles, ``in_ready_o`` high after ``STAGES`` cycles of ``out_ready_i``
   * - ``eb_arbiter``, ``eb_arbiter_four``
     - 3 and 4 inputs, 8-bit flits
     - one input moves per cycle and its flit is the output flit, no other input moves between a head and its tail, a waiting head is served within ``INPUTS - 1`` other packets, the output is valid whenever an eligible input is, and an offered output flit is held until taken
   * - ``eb_channel_cover``, ``eb_arbiter_cover``
     - as above
     - reachability of a full channel and of a head served after ``INPUTS - 1`` other packets, to show that the proofs are not vacuous

The testbench ``eb_channel`` runs channels of one to four stages under random
valid and ready against a queue model. It checks the full rate with both sides
always ready, reset asserted between clock edges in mid-traffic and a flit
offered from the first cycle after reset. The testbench ``eb_nets`` runs the
three subnetworks in the shipped configuration and in one with three engines
and short channels, with random backpressure on every port. It checks packets
of random length on every engine's stream (including flits offered at an
absent engine, which must never be taken), results from
every engine delivered whole, unmixed and in order per engine, table flits
reaching every sink once and in order, a stalled replica that holds the store
back by exactly its own path's depth, and an occupancy count kept as the
scheduler keeps it (``test_r7_occupancy``), which must equal the flits in the
channel plus the unsent flits of assigned packets plus the drain events in a
pipe as deep as the channel in every cycle.
