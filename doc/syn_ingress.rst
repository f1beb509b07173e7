Syndrome ingress
================

``fbp_syn_ingress`` is the slave of the syndrome stream. It judges every round
packet against the state of its patch, writes good rounds into the patch's
share of the ingress buffer, stamps them with their arrival cycle and passes
them to the detector former. The unit is split in two modules:
``fbp_syn_ingress`` holds the packet checks, the patch states and the event
outputs, and ``fbp_syn_ingress_buffer`` holds the shares, their occupancy and
the stream to the former. Its behaviour at the block's ports follows the
sections on reset, round packets, patch states and ingress events of the
interface chapter. This section describes the unit itself and the points that
chapter leaves open.

Packet checks
-------------

``tready`` is ``rst_ni`` itself, so a beat offered in the first cycle out of
reset is taken. A packet begins with the first beat after a beat with
``tlast`` (or after reset) and ends with the next beat with ``tlast``. Its
first beat is judged in the cycle it is taken, against the registered state of
the patch and the enables and halt of that cycle. The checks are applied in
the order of the table, and the first that matches gives the verdict.

.. list-table::
   :header-rows: 1

   * - check on the first beat
     - verdict
   * - ``patch`` not below ``CFG.patches``
     - ``MALFORMED``
   * - ``CTRL.enable`` or the patch's enable clear
     - drop
   * - patch halted by the register unit, or faulted by the ingress
     - drop
   * - ``RUNNING`` and ``start`` set
     - drop
   * - ``RUNNING``, round behind the expected round
     - repeat
   * - ``RUNNING``, round ahead of the expected round
     - ``MISSING`` fault
   * - ``DISABLED``, ``ARMED`` or ``ENDING`` and ``start`` clear
     - drop
   * - any other packet while the share holds two rounds
     - ``SHARE`` fault
   * - any other packet
     - accept

The verdict takes effect on the last beat, and only if the packet turned out
well formed: five beats, ``tlast`` on the fifth and no change of ``patch``,
``round``, ``start`` or ``end`` (the reserved bits are not compared). A
malformed packet of a patch in range counts one ``DROPS`` whatever its verdict,
so a short packet ahead of the expected round faults nothing. A long packet is
counted when its ``tlast`` arrives. ``MISSING`` and ``SHARE`` faults do not
count ``DROPS``. The counter pulses and ``fault_o`` are registered and appear
in the cycle after the last beat, and the patch state changes at the same edge.

A patch in ``DISABLED`` whose enable is set is judged as ``ARMED``, so a start
packet in the first cycle out of reset is accepted even though the state still
reads ``DISABLED`` in that cycle. A halt, an enable or a fault that changes
while a packet is arriving does not change its verdict. A packet that has any
beat in or across a cycle with the ``flush_i`` pulse of its first beat's patch
leaves no trace: no counter, no fault and no stored round.

Patch states
------------

The state machine holds the codes of the interface chapter. The ingress itself
enters ``FAULTED`` on its own ``MISSING`` and ``SHARE`` faults, so a packet that
arrives before the register unit raises the halt is already dropped. Halts for
other causes drop packets but leave the ingress state as it was. Each patch
also counts its ended experiments whose ``final_done_i`` has not yet come.

.. list-table::
   :header-rows: 1

   * - event
     - next state
   * - ``flush_i``
     - ``ARMED`` if the patch is enabled, else ``DISABLED``, ends and expected round cleared
   * - own ``MISSING`` or ``SHARE`` fault
     - ``FAULTED``
   * - accepted round with ``end``
     - ``ENDING``, one more end pending
   * - accepted round without ``end``
     - ``RUNNING``
   * - enable set in ``DISABLED``
     - ``ARMED``
   * - enable cleared in ``ARMED``
     - ``DISABLED``
   * - no end pending in ``ENDING``
     - ``ARMED``

``final_done_i`` lowers the count of pending ends in every state and is
ignored at zero. A patch in ``RUNNING`` or ``ENDING`` whose enable is cleared
drops its packets and keeps its state until the register unit's implicit
flush. The expected round is kept in ``ARMED`` and ``ENDING`` and cleared by a
flush and by reset. The count of pending ends is 6 bits wide, and an
assertion checks that it never saturates.

Shares
------

Each patch has two slots of five 64-bit words in one ``fbp_ram_1r1w`` of
``10 CFG.patches`` words (80 words, 5,120 bits, in the shipped configuration).
A packet's beats are written into the free slot as they arrive, and the round
becomes visible to the reader only when its fifth beat is accepted. A dropped
packet's slot is simply not committed. The round number, flags and arrival
stamp of each slot are kept in flops.

A round occupies its share from the cycle after its fifth beat is accepted
until the cycle after its fifth beat is taken by the former. A first beat that
arrives in the cycle the last beat of a full share is taken still finds the
share full. The first beat of a round is offered three cycles after its
arrival at the earliest, so with the former always ready a round stays in the
share for at least seven cycles. A patch that sends three packets back to
back, with fewer than two idle cycles before the third, therefore faults with
``SHARE`` even when the former keeps up.

Stream to the former
--------------------

Whole rounds are read out one beat per cycle, patches round-robin from the
patch after the last one served, in ascending order of patch index with a
wrap to patch 0, and the rounds of one patch in order. After reset the
search starts at patch 0. Reads run up to four beats ahead of the port
through one memory stage and an output buffer of three beats, which holds
the payload while ``round_ready_i`` is low. The output buffer has four slots
so that its 2-bit pointers never index past the end, and its credit keeps at
most three of them in use. A patch is served twice in a row only when no other patch had a round
stored when the first of the two was offered. A faulted patch's stored rounds
are still delivered until its flush.

A flush removes every round of the patch from the share and from the output
buffer, except a round whose first beat the former has taken in the flush
cycle or earlier. Such a round is completed, to keep the stream framed, and
its beats that were not yet read out of the share carry zero data. A first
beat that is on offer but not taken when the flush comes is withdrawn, which
is the only case in which ``round_valid_o`` falls without a transfer. The
detector former drops a round begun before the flush of its patch, so no round
from before a flush is formed after it.

Reset clears every state, share count, parser and output register. The share
memory keeps its contents, which no reader reaches before they are rewritten.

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
     - clock and synchronised asynchronous active-low reset
   * - ``syn_req_i``, ``syn_rsp_o``
     - in, out
     - ``syn_req_t``, ``syn_rsp_t``
     - round packets, ``tready`` high whenever ``rst_ni`` is high
   * - ``stamp_i``
     - in
     - ``stamp_t``
     - free-running cycle counter, sampled on the fifth beat
   * - ``global_enable_i``
     - in
     - 1
     - ``CTRL.enable``, packets are dropped while it is clear
   * - ``patch_enable_i``
     - in
     - 1 per patch
     - ``P_CTRL.enable``
   * - ``patch_halt_i``
     - in
     - 1 per patch
     - patch faulted or flushing, its packets are dropped
   * - ``flush_i``
     - in
     - 1 per patch
     - one-cycle pulse that clears the patch's share and state
   * - ``final_done_i``
     - in
     - 1 per patch
     - one-cycle pulse when a final record of the patch was committed
   * - ``round_valid_o``, ``round_ready_i``, ``round_beat_o``
     - out, in, out
     - ``fbp_round_beat_t``
     - stored rounds, five beats each
   * - ``fault_o``
     - out
     - ``fbp_fault_event_t``
     - ``MISSING`` and ``SHARE`` faults, one cycle valid
   * - ``patch_state_o``
     - out
     - 3 bits per patch
     - ``DISABLED`` 0, ``ARMED`` 1, ``RUNNING`` 2, ``ENDING`` 3, ``FAULTED`` 4
   * - ``expected_round_o``
     - out
     - ``round_t`` per patch
     - the next round a running patch accepts
   * - ``count_round_o``, ``count_drop_o``, ``count_repeat_o``
     - out
     - 1 per patch
     - one-cycle pulses for ``ROUNDS``, ``DROPS`` and ``REPEATS``
   * - ``count_malformed_o``
     - out
     - 1
     - one-cycle pulse for ``MALFORMED``

The type parameters ``syn_req_t`` and ``syn_rsp_t`` default to
``fbp_syn_req_t`` and ``fbp_syn_rsp_t``.

Verification
------------

The unit test ``dv/unit/syn_ingress`` compares every output in every cycle with
a model of the ingress rules written in the testbench: the counter pulses,
faults, patch states and expected rounds, and every delivered beat (patch,
round, flags, stamp, beat index, data and framing). The testbench also acts as
the register unit, which halts a faulted patch and flushes it, and as the
window manager, which pulses ``final_done_i`` a random time after an end round
was delivered. Inputs change at the falling clock edge. ``+test=NAME`` runs one
test, and all run by default.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``repeated_round``
     - two repeats in a running patch, then the expected round
   * - ``missing_round``
     - a gap, a packet while faulted, a flush and a new start
   * - ``start_while_running``
     - start packets at a new round and at a behind round
   * - ``nonstart_while_armed``
     - packets without ``start``, with and without ``end``, in ``ARMED``
   * - ``malformed``
     - short packets of one and three beats, long packets of six and nine, a ``tuser`` change, a short packet ahead of the expected round, changed reserved bits, patches 9 and 15
   * - ``disabled_patch``
     - a disabled patch, ``CTRL.enable`` clear, enable cleared while running
   * - ``halted_patch``
     - a halt from another unit while running, then a flush
   * - ``share_full``
     - former stalled while four patches send, one of them a third round, then a first beat in the cycle a full share's last beat leaves
   * - ``service_order``
     - patch 4 served last, then rounds of patches 2, 6 and 1 stored behind a stalled round of patch 4, expected in the order 6, 1, 2
   * - ``start_after_end``
     - ``ENDING`` with up to three ends pending, starts and other packets in it, ``final_done_i`` in ``RUNNING``
   * - ``flush_mid_traffic``
     - flushes while a round is half delivered, while a packet arrives and at random cycles under traffic
   * - ``reset_mid_packet``
     - reset inside a packet, a first beat offered during reset and one rising in the first cycle out of reset, reset with rounds stored
   * - ``r5_ingress_stamp``
     - 16 rounds held for 600 cycles by a stalled former, across a wrap of the stamp
   * - ``random``
     - 200,000 cycles of random packets of every kind on eight patches, random backpressure, flushes, halts, enables and one reset
