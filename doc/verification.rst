Verification
============

The block is verified by unit testbenches for the units with the most state,
a top-level testbench that drives the five ports against the Python reference
model, SymbiYosys proofs at small sizes, and a table of deliberate one-line
faults. The top-level testbench and its builds are described in the
Top-level testbench guide, the proofs in the chapter on formal proofs and the
mutant table in the Mutants guide.

Expected values come from the reference model or from the testbench's own
rules, never from the design. Every test runs with the design's concurrent
assertions enabled.

Correctness invariants
----------------------

Three invariants carry the correctness of the decoder. Each is checked where
it can fail, and no check uses the reference model's decoder.

.. list-table::
   :header-rows: 1

   * - invariant
     - check
     - where it runs
   * - converged corrections reproduce the window syndrome
     - For every result that reports convergence, each enabled check of the
       committed slots is recomputed from the profile, the job's masks and
       committed history and the result's own decisions, and must equal the
       job's syndrome. At the top level the same check is bound on the window
       manager's job and result streams, reads the profile from the profile
       port, and also requires every job's history to equal what the patch
       committed for those rounds.
     - ``engine`` unit test (``check_syndrome``), every top-level test
       (``dv/tb/sva/fbp_syndrome_check.sv``)
   * - no job reads or writes another patch's memory
     - Assertions at the ports of each memory that is divided by patch require
       the row read or written to lie in the region of the patch served: the
       window manager's detector and committed-history memories
       (``det_write_own_patch_a``, ``det_read_own_patch_a``,
       ``history_write_own_patch_a``, ``history_read_own_patch_a``), the
       detector former's check history (``history_write_own_patch_a``,
       ``history_own_patch_a``) and the ingress share memory
       (``share_write_own_patch_a``, ``share_read_own_patch_a``). The commit
       unit's mask memory is divided by profile slot and phase, and its
       assertions (``mask_read_own_row_a``, ``mask_write_own_row_a``) check
       that row instead.
     - every unit and top-level test of those units
   * - occupancy counts match the flits actually in flight
     - The top level counts the flits granted, sent and drained on each
       engine's job channel and asserts that the scheduler's occupancy equals
       the granted flits less the drains it has applied
       (``occupancy_matches_flits_a``), and that a channel never holds more
       than it was sent.
     - every top-level test, ``eb_nets`` unit test (occupancy as the
       scheduler keeps it)

The checks were shown to fail on copies of the design with one fault each
(a flipped decision bit, an address moved by one row), which were not kept.

Deadline and isolation
----------------------

The top-level testbench measures every record's latency against the 2,400
cycle deadline, and compares the records of the isolation tests with a run
without the noisy or swapping patch. Two timetable assertions at the top
level (``round_within_forming_a``, ``commit_by_job_end_a``) check the
conditions under which the scheduling chapter promises isolation.
