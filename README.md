# Fanning-BPD

Release 1.0. Fanning-BPD is a real-time belief-propagation decoder for
Floquet codes. It decodes up to eight logical patches at once, each running
the honeycomb code or a period-6 Floquet color-code schedule, over sliding
windows of up to eight rounds. A pool of up to four layered normalised min-sum engines is shared by
every patch under hard deadlines, and each patch receives a Pauli-frame update
for the rounds of each window it commits. The RTL is SystemVerilog for ASAP7
on one 600 MHz clock.

```
 s_axis_syn --> ingress --> detector former --> window manager ==job net==> engine 0..3
                                 ^                   ^      ^                 |     ^
 s_axi_prof --> schedule store --+----- table net ---+------+-----------------+-----+
                                                     |      +-- fair scheduler <-- sideband
 m_axis_frm <-- commit <========================= result net <================= engine 0..3
 s_apb <-> control and status --> every unit, irq_o
```

## Features

- 64-bit AXI4-Stream syndrome input with per-patch round tracking, gap and
  duplicate detection, arrival stamps and a two-round share per patch.
- Detectors of up to 12 terms from the current and six earlier rounds, with
  separate boundary rules for the experiment start and for profile swaps.
- Four profile slots of up to six phases, loaded through a 64-bit AXI4 write
  port, checked at activation and shadowed per patch, so a patch can swap its
  profile at a round boundary while the others decode.
- Per-patch windows of 2 to 8 rounds with any commit depth below the window,
  committed history folded into every later window, and a final job that
  commits the rest of an experiment.
- Timetable scheduling: a job enters at a time fixed by its round stamps and
  its patch's previous reservation, is dispatched earliest deadline first
  (overdue jobs first, for a wait of any length) and reserves extra
  iterations under an admission test that predicts the other patches' next
  jobs, final jobs included from the end round. Unpredicted jobs revoke
  reserved extras, those with deadlines close together in one decision, and
  a faulted or flushed patch's extras are revoked within 10 cycles. No
  decision depends on how another patch's jobs converge.
- One iteration budget per job held in an engine: an engine holds at most one
  stored job beside the one decoding, keeps each job's budget with the tag of
  its start, and applies a revocation only to the job it names.
- Three separate elastic subnetworks (job, table, result) of two-slot
  buffers, with a job stream per engine and a wormhole-routed result
  subnetwork behind a round-robin arbiter.
- Engines with 128 lanes, checks that can continue from one beat into the
  next, 6-bit messages (5 to 8 supported), 8-bit posteriors, an exact
  convergence test and restart legs, with memories sized from the build's
  largest window.
- A commit unit that takes one result flit a cycle, so the records of jobs
  that end together leave the frame port a packet length apart.
- APB4 registers with per-patch counters, fault containment, per-patch flush
  and interrupts, and a C header for software (`sw/fbp_regs.h`).
- RAM wrappers that keep arrays of up to 4,096 bits in flops and tile larger
  ones from the ASAP7 `fakeram` and `fakeregfile` macros.

The specification is the reference manual in `doc/`. It holds the chapters
Interface (ports, packets, profile image, registers, errors), Decoding
algorithm (the arithmetic that every decision follows), Scheduling, Design
(units and memories), Formal proofs, Verification (the correctness invariants
and their checks) and one chapter per unit. The Design review chapter lists
the review findings and the test that covers each.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, `fbp.f` lists the shipped build |
| `dv/unit/` | unit testbenches, one folder per test |
| `dv/tb/` | top-level testbench, its drivers, scoreboard, covergroups, bound checkers, builds and test list |
| `dv/tests/cases/` | inputs the project generates itself and keeps, each with the command that remakes it |
| `dv/lint/` | wrappers of the parameter builds, taken as tops by lint and elaboration, and the reduced engine builds laid out |
| `dv/macros/` | simulation models of the ASAP7 RAM macros (not part of the shipped list) |
| `dv/gate/` | netlist wrapper and reset-from-unknown testbench |
| `dv/model/` | Python reference model and vector generator |
| `dv/formal/` | SymbiYosys proofs and their checkers |
| `dv/mutants/` | mutant table (deliberate test bugs, applied only to copies) |
| `doc/` | reference manual in reStructuredText |
| `syn/`, `pnr/` | constraints and layout settings |
| `sw/` | register header |
| `tools/` | everything that names the commercial tools, described in its own Tools guide |

## Running the tests

```
make ci
```

runs lint, test, elab, coverage, formal and mutants, prints the time of each
step and ends with the line `ci: N passed, M failed`. `JOBS` (default `nproc`)
sets how many builds and runs go at once. Lint, elab and the proofs run beside
the test step, and the mutants start once the unit tests are done. The test
step builds every unit test and the default and one-engine top-level builds
with coverage counters and assertions on, and the other builds with assertions
only. `make coverage` merges the counted runs. `make help` lists the main
targets. The tools that run each step, and their versions, are given in the
Tools guide in `tools/`.

Each folder `dv/unit/<name>/` is one test, run alone by `make test-<name>`.
Its `sources.f` lists the RTL files and then the testbench files, by their
paths from the repository root, and can carry a build option with its reason
(the store's test turns off one slow optimisation pass). The testbench top is
`tb_<name>`. The
optional file `seeds` lists the seeds (1, 2 and 3 when it is missing) and
`plusargs` adds arguments to every run. Each seed is a run of its own, which
starts from random register state and gets `+seed=N`. A run passes when it
exits with 0 and prints the line `PASS tb_<name>` exactly once. Test builds
use `-Wall` with warnings as errors, so a testbench waives a warning with a
`lint_off` comment that gives the reason. `dv/known_failures.txt` lists the
runs that are known to fail, each with a reason; they are reported but do
not fail `make test`.

The top-level tests are listed in `dv/tb/tests.txt` with the build they run
on, and the builds (the shipped eight patches and four engines, one engine,
and three smaller or narrower sizes) in `dv/tb/configs.txt`. Each build is
compiled once and its tests run in parallel. The Top-level testbench guide in
`dv/tb/` describes the builds, `TOPTB_CONFIG` and `TOPTB_ONLY`.

## Measured results

Each figure names the make target that measured it. Top-level figures are from
seed 1. Every row was measured on the release tree (the RTL of this commit).

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detector forming, eight patches back to back | about 32 cycles a round | 24.0 cycles a round, an aligned wave of eight rounds formed in 211 cycles | `make test-det_former` |
| beats a round slice of the shipped profiles, split checks allowed | 7 for the 12x18 honeycomb | not met: 12x18 honeycomb 8 (no split placed), 12x24 color code 6 (the least its bank loads allow), 9x12 honeycomb 5 (lane bound 4); see the known issues | `make test-model` (compiler tests), `python3 dv/tb/gen_top.py --full-profile` |
| 12 iterations of a window of 56 beats (seven a slot, split checks) | 650 to 780 cycles | 689 cycles from the first posterior read to the last completion (672 + 17), seeds 1 to 3 | `make test-engine` (test `occupancy`) |
| the same at 64 beats (eight a slot, as the 12x18 honeycomb takes) | 650 to 780 cycles | not met: 785 cycles (768 + 17), seeds 1 to 3 | `make test-engine` (test `occupancy`) |
| engine occupancy per job, first job flit to last result flit | about 800 cycles | 737, 732 and 728 cycles at 56 beats, 837, 826 and 828 at 64 beats (seeds 1 to 3) | `make test-engine` (test `occupancy`) |
| the same at 64 beats with 3 and 5 extras over three restart legs of one iteration, against the scheduling chapter's charge from the first flit | within the charge | 3 extras: 1,117, 1,115 and 1,115 cycles against 1,138; 5 extras: 1,243, 1,247 and 1,232 against 1,266; three leg switches in each run | `make test-engine` (test `occupancy`) |
| engine decisions, iterations and flags against the fixed-point model, message widths 5 to 8 | bit-exact | 88 of 88 vector sets bit-exact, 22 at each width, among them 10 split-check sets a width (a split in an iteration's last beat, at the first and last beat pair of a slice, across leg switches, under a squash and a revocation, in windows shorter than D, from every starting phase, the review's X3 case, and the stored 12x18 image) | `make test-engine-vectors` |
| converged results reproduce their window's folded syndrome, recomputed from the profile | every converged result | checked on every converged result of the engine tests and of every top-level run, none failing | `make test-engine`, `make test-top` |
| logical failures, fixed point against floating point, honeycomb, q = 0.01, 3,000 experiments | within 10% relative | 510 against 539 (-5.4%) | `make accuracy` |
| the same for the color code | within 10% relative | 935 against 932 (+0.3%) | `make accuracy` |
| commit deadline at full load, sampled syndromes (eight patches, four engines, 9x12 profile) | 2,400 cycles | 56 records, mean 1,130, maximum 1,654 cycles, none late | `make test-top` (`four_engines_full_load`) |
| commit deadline at worst-case density, eight patches never converging at the largest weight, aligned, 9x12 profile | 2,400 cycles | 56 records (8 with extras, which the admission refuses while other jobs wait), maximum 1,981 cycles, none late | `make test-top` (`worst_case_aligned`) |
| the same, windows 300 cycles apart | 2,400 cycles | 56 records, 46 with extras, maximum 1,627 cycles, none late | `make test-top` (`worst_case_staggered`) |
| the same on the full-size 12x18 profile (8 beats a round, every job takes its whole charge), aligned | 2,400 cycles | 56 records, 8 with extras, mean 1,576, maximum 2,269 cycles, none late | `make test-top` (`full_worst_case_aligned`) |
| the same, windows 300 cycles apart, full-size profile | 2,400 cycles | 56 records, 46 with extras, maximum 2,218 cycles, none late | `make test-top` (`full_worst_case_staggered`) |
| the same on the one-engine build, 3,000-cycle rounds, windows 1,500 cycles apart | 2,400 cycles | 56 records, all with extras, maximum 1,696 cycles, none late | `make test-top` (`worst_case_one_engine`, build `e1`) |
| job load, grant to the first and last flit at the engine, aligned waves of eight jobs of W = 8 | first flit by 8 cycles, last by 35 (`CHARGE_LOAD`) | checked on every job of every top-level run by `fbp_load_check`, none failing; from the sender alone 4 and 31 cycles | `make test-top`, `make test-window_mgr` (`aligned_wave`) |
| all eight patches end one round after an aligned window, 9x12 profile | 2,400 cycles | 40 records, mean 1,276, maximum 2,201 cycles, none late | `make test-top` (`aligned_final_flush`) |
| the same on the full-size profile | 2,400 cycles | 40 records, mean 1,629, maximum 2,396 cycles, none late (4 cycles of margin) | `make test-top` (`full_aligned_final_flush`) |
| the same with `P_WEIGHT` 63 on every patch, so every credit stands at its cap, 9x12 and full-size profiles | 2,400 cycles, every record in the model's allowed set | 9x12: 40 records, 3 with extras, mean 1,340, maximum 2,201 cycles; full size: 40 records, 4 with extras, mean 1,677, maximum 2,396 cycles; none late, every record in the model's allowed set | `make test-top` (`aligned_final_flush_capped`, `full_aligned_final_flush_capped`) |
| final jobs revoking the reserved extras of every engine, 9x12 and full-size profiles | no late record, revoked records bit-exact | 9x12: 16 records, maximum 2,006 cycles, none late; full size: 16 records, mean 2,119, maximum 2,303 cycles, none late | `make test-top` (`revocation_final_jobs`, `full_revocation_final_jobs`) |
| final jobs of patches that end at different rounds | 2,400 cycles | 21 records, mean 1,074, maximum 2,715 cycles, one late (patch 0 sends a W 2, C 1 round every 150 cycles, above the load the deadline is promised for) | `make test-top` (`final_flush`) |
| honeycomb and color-code (12x24) patches side by side at full load, 9x12 and full-size profiles | 2,400 cycles | 9x12: 80 records, maximum 1,625 cycles; full size: 80 records, mean 1,381, maximum 1,916 cycles; none late | `make test-top` (`color_mix`, `full_color_mix`) |
| isolation, one patch never converging at the largest weight | bit-identical, at most 5% | 9x12 and full size: identical records, 35 of 35 latencies of the other patches equal (largest ratio 1.000), the noisy patch ran extras on 5 of 5 records | `make test-top` (`noisy_patch_isolation`, `full_noisy_patch_isolation`) |
| isolation, one patch swapping its profile or converging early | bit-identical, at most 5% | swap: identical records, 34 latencies of the other patches equal, largest ratio 1.000 (also with a noisy patch beside the swap); early finish: identical records, 30 latencies equal, largest ratio 1.011 | `make test-top` (`profile_swap_isolation`, `noisy_swap_isolation`, `early_finish_isolation`) |
| records at the counts charged while the frame port is held for stretches longer than a job | bit-exact, no hang | 3 of 3 seeds pass, every record matching the model at the count it reports | `make test-top` (`held_results`) |
| records of results sent back to back, frame port and window manager ready | one result packet's length apart | every record of 4 waves of eight over seeds 1 to 3 leaves one packet length after the one before, and the result network never waits | `make test-commit` |
| a flush written one cycle after the commit unit takes the header of the patch's second result, frame port free and then held for 2,000 cycles | no record of the old epoch after the flush, the next experiment and the other patches' records bit-exact | pass: with the port free the flush ended 13 cycles after the header, with the port held 2,005 cycles after it, the in-flight result leaving as a record before the flush ended in both, `STALE` 0, 19 of 19 records of the free-port run matching the model (records held behind the port are late by design) | `make test-top` (`flush_in_flight`) |
| a faulted or flushed patch's extras revoked and its prediction dropped, one engine | the other patch's records as in the interface chapter | both pass | `make test-top` (`fault_revocation`, `flush_revocation`, build `e1`) |
| registers: `ITER.maximum` above 32, `P_STATUS` from the first cycle after a flush | `PSLVERR` and the register kept, `ARMED` or `DISABLED` with no cycle of `DISABLED` before `ARMED` | `iter_limit`, `iter_fields` and `flush_end_status` pass | `make test-top` (`iter_limit`, `iter_fields`, `flush_end_status`) |
| a flush 5 and 7 cycles after a W 8 grant, while the job packet is sent; the end of a flush read from `P_CTRL`, for an idle and a busy patch; clearing `P_CTRL.enable` on a running patch; a late record with the late interrupt enabled; `ITER.maximum` 14 with a patch that never converges | as the interface chapter states | all pass: the flush ends 3 cycles after the packet's last flit, `STALE` 1 and no record of the old epoch; `P_STATUS` reads `ARMED` and the start packet is taken in the first cycle the flush bit reads clear; the implicit flush reads `FLUSHING` and then `DISABLED`; `IRQ_STATUS.late` sets a cycle after the late record is offered and `irq_o` follows every read a cycle later; no record above 14 iterations | `make test-top` (`flush_packet_in_flight`, `flush_end_control`, `enable_clear_flush`, `late_interrupt`, `iter_maximum_applied`) |
| ports of the top in reset and after it, the `p1_e1_w2_m5` build, two resets | every ready and valid low up to edge 2, `tready` from edge 2, `awready` and `pready` from edge 3, a flush of an idle patch reading `FLUSHING` and then `DISABLED` | 3 of 3 seeds pass, and mutant rows M32 (three synchroniser stages) and M37 are killed by it | `make test-top_reset` |
| the aligned final flush and joint revocation in the scheduler alone, eight patches and four engines | every final record by 3,000 cycles, one revocation decision | 3 of 3 seeds pass, with the testbench's own reference check of rules 1 to 4 and of the engine choice (lowest channel occupancy, then lowest index) on every grant, and the leg-switch charge of the extras | `make test-fair_sched` |
| load-time checks of profile images | each refused kind with its code, an image at every limit accepted | 6 of 6 seeds pass, codes 1 to 6, split checks in random images, a phase of 288 checks, 96 detectors, 288 mechanisms and 864 lanes accepted | `make test-sched_store` |
| SymbiYosys proofs: elastic channel and arbiter, scheduler safety and bounded wait, commit order, exactly once | every proof passes, bounded ones at their stated depths | 14 of 14 pass (35 min 26 s at the low priority beside the test step of CI, 343 s alone at `JOBS=4`); `commit_once_prove` and `window_once_prove` unbounded by k-induction, `commit_once` to depth 30, `commit_order` to depth 16 on the reduced package, `sched_safety` to depth 30 with the grant spacing among its properties, `sched_wait` to depth 32 | `make formal` |
| Verilator `-Wall` and slang on the five builds | clean | 11 of 11 pass | `make lint` |
| every build through the synthesis lint (no latch, loop, undriven or multiply driven net) | 5 of 5 builds | 5 of 5 pass | `make elab` |
| line and branch coverage of `rtl/`, unit runs and the default and one-engine top-level runs merged | 90%, every cover bin | lines 96.2% (1,842 of 1,914), branches 98.4% (1,039 of 1,056), 63 of 63 cover bins, two bins excluded with their reasons in `dv/coverage_exclusions.txt` | `make coverage` |
| mutant rows | 30 rows, every row killed or proved equivalent, at most two waived | not met: 36 rows over the joined units, 18 of them control logic, all run on the release tree: 27 killed, M18, M21, M22, M26, M27 and M31 proved equivalent, M19 and M20 waived, and M42 surviving (listed as a known issue) | `make mutants` |
| top-level tests under the commercial simulator, seed 1 | pass | `registers`, `reset_midtraffic`, `flush_in_flight`, `iter_limit`, `iter_fields`, `flush_end_status`, `aligned_final_flush_capped` and `full_aligned_final_flush_capped` pass, with the records and figures of the Verilator runs; with the proof checkers bound, `one_patch`, `final_flush`, `flush_in_flight`, `iter_limit`, `flush_end_status` and `aligned_final_flush_capped` pass | the simulator targets of the Tools guide, their test lists set to these tests |
| netlist from unknown state through reset | every control output known | pass on the full-size netlist | `make gate-reset` |
| one top-level test on the synthesized netlist | pass | `one_patch` passes on the full-size netlist, 8 records, maximum 842 cycles, each compared with the model | `make gate-top GATE_TEST=one_patch` |
| CI on an eight-core machine | 30 minutes | not met: 55 min 2 s at `JOBS=8` on a clean clone with an empty `HOME` (test 54 min 57 s, with lint 24 min 50 s, elab 2 min 6 s, formal 53 min 37 s and mutants 30 min 59 s beside it); 201 runs, 11 lint runs, 5 elaborations, 14 proofs and 35 mutant rows passed, M42 reported as a known survivor | `make ci` |

Synthesis at the ASAP7 slow corner against `syn/fbp_top.sdc` (1,667 ps).
"Estimate" is the synthesis tool's own figure, which allows for the buffering
that layout adds, and "as written" times the netlist before any buffering.
The large negative "as written" figures are unbuffered nets that drive many
macro pins or the reset net. A unit alone has its ports at the SDC's 400 ps
input delay, so its border paths are stricter than in the top. The two tops
and `fbp_fair_sched` were measured on the release tree. The other units were
measured before the scheduler's last change (the leg-switch charge of extra
iterations), which adds two functions to the package and no logic outside
the scheduler.

| unit | cells | area (um2) | flops | macros | estimate (ps) | make target |
| --- | --- | --- | --- | --- | --- | --- |
| `fbp_top`, full size, four engines | 3,611,722 | 724,564 | 600,037 | 785 | -39 (latest path in the registers, `u_csr.stamp_q` to `u_csr.counter_q[1071]`; latest engine border -42.5 from `u_conv.tags_q` to the walker's `tags_i`; as written -7,662, the store check's `term_phase_q` to 40 macro read-address pins) | `make synth SYNTH_TOP=fbp_top SYNTH_THREADS=4` |
| each engine inside it | 820,816 | 153,015 | 133,957 | 140 | | the same |
| one patch, one engine, W 2, 5-bit messages | 907,950 | 226,784 | 163,968 | 352 | +8 (the commit unit's `stage_select_q` to `record_q`) | `make synth SYNTH_TOP=fbp_top_p1_e1_w2_m5` |
| `fbp_engine`, alone and flattened | 870,532 | 159,755 | 145,950 | 140 | +8 (latest path from a beat RAM's read row register to the walker's `lane_entry_o`) | `make synth-unit SYNTH_TOP=fbp_engine` |
| `fbp_engine`, walker and datapath kept as in `fbp_top` | 829,011 | 153,810 | 133,971 | 140 | +15 (a beat RAM's read row register to the walker's `lane_entry_o`) | `make synth SYNTH_TOP=fbp_engine SYNTH_KEEP="fbp_bp_engine fbp_graph_walker"` |
| `fbp_graph_walker`, alone and flattened | 228,560 | 67,965 | 51,580 | 128 | +7 (a beat RAM's read row register to `lane_entry_o`) | `make synth-unit SYNTH_TOP=fbp_graph_walker` |
| `fbp_bp_engine`, 32 lanes, W 2 | 152,705 | 21,828 | 30,138 | 0 | +2 (`flags_q` to `lane_delta_q`) | `make synth SYNTH_TOP=fbp_bp_engine_small` |
| `fbp_graph_walker`, 32 lanes, W 2 | 143,045 | 29,887 | 37,939 | 32 | +13 | `make synth SYNTH_TOP=fbp_graph_walker_small` |
| `fbp_bp_check_tree` | 82,759 | 11,106 | 13,882 | 0 | +8 (`magnitude_i` to `middle_prefix_q`) | `make synth SYNTH_TOP=fbp_bp_check_tree` |
| `fbp_conv_ctrl` | 11,571 | 1,737 | 3,739 | 0 | +85 | `make synth SYNTH_TOP=fbp_conv_ctrl` |
| `fbp_bp_bank` | 1,585 | 229 | 278 | 0 | +40 | `make synth SYNTH_TOP=fbp_bp_bank` |
| `fbp_det_former` | 82,274 | 33,404 | 7,692 | 65 | +13 (`round_beat_i` to `u_select.start_distance_q`) | `make synth SYNTH_TOP=fbp_det_former` |
| `fbp_syn_ingress` | 5,926 | 1,145 | 1,386 | 1 | +7 (`u_buffer.pend_patch_q` to `u_buffer.inflight_entry_q`) | `make synth SYNTH_TOP=fbp_syn_ingress` |
| `fbp_window_mgr`, a packet stream per engine | 72,552 | 12,877 | 19,151 | 9 | +8 (the grant queue's head to a stream's tags) | `make synth SYNTH_TOP=fbp_window_mgr` |
| `fbp_fair_sched` | 15,012 | 2,224 | 2,002 | 0 | +40 (`request_i` to the order matrix's `before_q`) | `make synth SYNTH_TOP=fbp_fair_sched` |
| `fbp_sched_store` | 15,497 | 43,474 | 2,644 | 150 | +10 (as written -7,956, `term_phase_q` to the term RAMs' read addresses) | `make synth SYNTH_TOP=fbp_sched_store` |
| `fbp_commit`, a result flit every cycle | 53,506 | 8,027 | 14,909 | 0 | +10 | `make synth SYNTH_TOP=fbp_commit` |
| `fbp_csr` | 13,877 | 2,058 | 2,524 | 0 | +9 | `make synth SYNTH_TOP=fbp_csr` |
| `fbp_eb_table_net` | 16,121 | 2,460 | 5,076 | 0 | +51 | `make synth SYNTH_TOP=fbp_eb_table_net` |
| `fbp_eb_job_net`, a channel per engine stream | 13,422 | 2,050 | 4,240 | 0 | +285 | `make synth SYNTH_TOP=fbp_eb_job_net` |
| `fbp_eb_result_net` | 12,873 | 2,160 | 4,447 | 0 | +59 | `make synth SYNTH_TOP=fbp_eb_result_net` |

The full-size run took 16 minutes on four threads beside other builds, with a peak of 11.7 GB. Against the
tree before this release's changes (3,392,966 cells, -136 ps) it grew by the
split checks, the merge stage, the 289 stride, the registered engine borders
and the per-engine packet streams.

The block is far past 40,000 cells, so it is laid out unit by unit from
`pnr/config.mk` and `syn/fbp_top.sdc`, and the engine by its own units, with
the core and walker at 32 lanes and a 2-round window (`dv/lint/fbp_bp_engine_small.sv`,
`dv/lint/fbp_graph_walker_small.sv`), because their full size is far past
what one layout run takes here. Cells include the buffers that layout adds
and no fill, and area is that of the cells and macros. `fbp_fair_sched` was
laid out on the release tree and the other units before the scheduler's last
change, as for synthesis.

| unit | cells | area (um2) | router DRC | routed nets | WC setup | WC hold | BC setup | BC hold | routed netlist against RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `fbp_syn_ingress` | 9,050 and 1 macro | 1,388.4 | 0 | 8,772 of 8,772 | +123.1 ps | +36.2 ps | +646.7 ps | +4.0 ps | equal |
| `fbp_fair_sched` | 18,815 | 2,493.6 | 0 | 19,937 of 19,937 | +144.6 ps | +31.3 ps | +495.6 ps | +7.1 ps | equal |
| `fbp_csr` | 17,545 | 2,309.9 | 0 | 17,284 of 17,284 | +168.3 ps | +22.8 ps | +506.5 ps | +9.1 ps | equal |
| `fbp_window_mgr` | 119,306 and 9 macros | 16,642.0 | 0 | 115,595 of 115,595 | +225.2 ps | +19.4 ps | +655.9 ps | +7.4 ps | equal |
| `fbp_conv_ctrl` | 20,975 | 2,524.5 | 0 | 20,542 of 20,542 | +635.1 ps | +20.5 ps | +728.6 ps | +8.3 ps | equal |
| `fbp_bp_check_tree` | 103,737 | 12,762.8 | 0 | 102,061 of 102,061 | +170.7 ps | +44.7 ps | +671.9 ps | +7.8 ps | equal |
| `fbp_bp_engine`, 32 lanes, W 2 | 223,072 | 27,847.6 | 0 | 231,994 of 231,994 | +262.8 ps | +54.9 ps | +732.5 ps | +4.6 ps | equal |
| `fbp_graph_walker`, 32 lanes, W 2 | 276,819 and 32 macros | 40,848.6 | 0 | 271,636 of 271,636 | +113.3 ps | +23.2 ps | +652.9 ps | +7.5 ps | equal |
| `fbp_det_former` | 126,430 and 65 macros | 37,871.1 | 0 | 124,550 of 124,550 | +99.9 ps | +58.9 ps | +506.0 ps | +7.7 ps | equal |
| `fbp_sched_store` | 63,936 and 150 macros | 47,171.3 | 0 | 54,350 of 54,350 | +94.0 ps | +66.6 ps | +651.0 ps | +7.3 ps | equal |
| `fbp_commit` | 84,776 | 10,562.2 | 0 | 82,876 of 82,876 | +179.3 ps | +29.8 ps | +511.2 ps | +8.7 ps | equal |
| `fbp_eb_job_net` | 22,478 | 2,782.7 | 0 | 22,218 of 22,218 | +735.5 ps | +31.9 ps | +780.7 ps | +9.0 ps | equal |
| `fbp_eb_result_net` | 23,103 | 2,960.8 | 0 | 22,811 of 22,811 | +605.6 ps | +26.2 ps | +877.1 ps | +7.2 ps | equal |
| `fbp_eb_table_net` | 24,247 | 3,106.6 | 0 | 23,321 of 23,321 | +808.6 ps | +18.8 ps | +970.7 ps | +8.6 ps | equal |
| `fbp_bp_bank` | 2,297 | 276.6 | 0 | 2,492 of 2,492 | +294.6 ps | +52.6 ps | +739.9 ps | +8.4 ps | equal |

Each row is measured by `make pnr SYNTH_TOP=<unit>`, which ends with
`make pnr-check`, and by `make equiv SYNTH_TOP=<unit>`. Hold repair keeps
10 ps in hand on the global routes, and detailed routing then takes up to
6 ps of it at the BC corner.

The accuracy runs use measurement-flip noise only, for the reason given in
the known issues.

## Known issues

Each item is one line and its reason. A failing test listed here is also in
`dv/known_failures.txt`, so that it runs and is reported without failing CI;
at this release that file lists no test run and one mutant row, M42.

- The shipped 12x18 honeycomb packs into 8 beats a round slice, not the 7 aimed at, after two attempts this release. Under the old posterior layout no mechanism numbering brings every bank's load to 7 (a count over each group of four banks 32 apart allows 40 indices where 40.5 are needed). The layout then moved to a slot stride of 289, so a slot shifts the banks by an odd step, and the compiler's best packing at 7 beats still left 50 bank collisions. The engine therefore keeps room for 8 beats a slice (64 message rows) and the scheduler charges `L_max(W) = max(8 W, 17)`, so 12 iterations of a full window take 785 cycles against the 650 to 780 aimed at, an engine holds such a job for 822 to 837 cycles against about 800, and the model test `test_full_image_fills_seven_beats` is an expected failure (`make test-model`).
- At 8 beats a slice and 12 guaranteed iterations the scheduling chapter's worst-case sum for the aligned final flush gives job ends by 3,120 cycles, past the final jobs' deadline of 3,000. The full-size tests meet it with every record under 2,400 cycles (`full_aligned_final_flush` and its capped form peak at 2,396), because engines finish their jobs before their charges end, but the margin is 4 cycles and the timetable alone does not promise it.
- The full-size `fbp_top` misses 1,667 ps in the synthesis estimate by 39 ps, after two attempts this release (-136 ps before them, -60 ps with the engine's borders registered). Its latest path runs inside the register block, from `u_csr.stamp_q` to `u_csr.counter_q[1071]`, and its latest engine border is -42.5 ps, from `u_conv.tags_q` to the walker's `tags_i`. The register block alone meets by 9 ps, and the engine alone by 8 ps flattened and 15 ps with its walker and datapath kept (`make synth SYNTH_TOP=fbp_top`).
- The squash reaches the datapath a cycle after a job ends, so the update of that cycle still lands, which can be the first part of a split check of the next iteration. No reported decision, count or flag changes, because the decisions are taken when the job ends and the next job initialises every posterior, but the posteriors of an ended job are then not those of one iteration.
- When two edges of a split check tie at `min1`, the new messages do not depend on which holds the index, so no test can tell an error in the split index order.
- The per-engine packet streams hold about 3,700 flops each, so the window manager grows from 8,287 to 19,151 flops, and its worst path (the grant queue's head to a stream's tags) meets the synthesis estimate by 8 ps (`make synth SYNTH_TOP=fbp_window_mgr`).
- The job charge has no queue term because the scheduler's settling time keeps grants nine cycles apart, one more than the packet reader's eight cycles a job. The spacing is asserted in every run and proved only to depth 30 (`sched_safety`).
- Deadlines and isolation are promised only while the frame port takes every record when offered, and the top-level job-end and job-load assertions allow 4,800 cycles after a hold.
- Top-level test `final_flush` gives one late record (2,715 cycles): patch 0 sends a W 2, C 1 round every 150 cycles, but its jobs can follow one another only about every 367 cycles (scheduling chapter, Loads above the budget). The interface chapter promises the deadline only at one round per microsecond, and the test checks the late flag rather than the deadline.
- A request that rises after its deadline has passed goes behind jobs that were already overdue, as the scheduling chapter states.
- `commit_order` is proved to depth 16 on the reduced package, because its steps grow 1.5 to 2 times each past that depth; its cover reaches a second record of one patch at step 13. With the commit unit in place the exactly-once covers reach the header of a third job but not its transfer; the third transfer is reached only in the window manager's own proof.
- The unbounded forms of `sched_safety` and `sched_wait` are undecided (`make formal-extra`), so they are claimed to depths 30 and 32. `sched_wait` ties the arrival prediction, flush and halt to zero, and the formal chapter argues from the scheduling chapter, without a proof, that neither lengthens a wait.
- The reduced engine builds laid out (32 lanes) cannot decode the shipped profiles, and their BC hold is thin (+4.6 ps core, +7.5 ps walker). Laid out alone, the walker takes 108,154 hold buffers, about 39% of its cells, because its tree reaches the registers at about 428 ps against the ports' 110 ps, so its standalone cell count overstates what it takes in the top.
- The ports are timed against a virtual clock with a fixed 110 ps latency, while the trees of units laid out alone run from about 114 to 503 ps, so deep-tree units carry extra hold buffers on their port paths.
- The layout reads copies of the `fakeregfile` abstracts with their M4 power stripes pulled back 0.2 um from the pin edge (`pnr/trim_macro_power.py`), because the originals gave 314 router DRC violations at the pins.
- The macros have one timing view, which serves both the WC and the BC corner.
- One run of `make equiv SYNTH_TOP=fbp_eb_result_net` stopped after a second with exit 2, reporting the routed netlist missing although it was in place, and the same command passed when run again. The cause was not found.
- The walker's prior tables take 46,080 flop bits an engine and its beat tables 512 register files, because the RAM wrappers have no write mask.
- The scheduler unit test's reference, the load check and the top-level late verdict take the charge terms and the deadline from the package, so a wrong constant there moves the design and these checks together. Only the Python model and its tests write the scheduling chapter's figures out on their own.
- In the scheduler unit test the lowest-occupancy part of the engine choice decides only 2 or 3 grants a seed, all in its directed phases, because under the timetable an engine's channel is empty when it opens and almost every grant is a tie.
- The formal bound checker's extra-iteration check leaves out the pipeline margin `M` of rule 2, so it is 8 cycles looser than the rule; the scheduler unit test's reference checks rule 2 exactly.
- `CHARGE_LOAD` is 7 + 28 cycles in every build, which is exact for the four job-channel stages that every build with a scheduler uses. A build with more stages would be undercharged, which `fbp_load_check` would report at the top.
- The model's estimate of an engine's own pace, used for record times and for the iteration at which a revoked job stops, takes `max(B W, 16)` cycles an iteration where the engine takes `max(B W, 17)`, and leaves out leg switches.
- The leg-switch charge of the extras, `min(x, 3) * 32` cycles, is taken whether or not the profile has restart legs, so a job with extras on a profile without legs is charged up to 96 cycles it never uses.
- Not tested at the top: a fault record already offered on a held frame port, which the interface chapter states outlives a flush; the zero fields of a fault record; requests that meet in one cycle (an `IRQ_STATUS` clear with a new event, a counter update at the end of a flush, writes during a flush); a write to a slot that only stored rounds or jobs still use.
- `flush_in_flight` accepts either a record or a `STALE` count for the result whose header was taken just before the flush, where the interface chapter says the result completes. The commit unit's own test requires the record.
- A planted change that drops the commit unit's hold of a flush while a result packet is open and its decision stage is empty did not fail `flush_in_flight` (seeds 1 and 2), because in that test the decision stage never empties inside a result. Whether the result network can leave such a gap was not checked.
- Mutant row M42 (`fbp_bp_bank`, `<=` in place of `<` on the read entry) survives the engine test. A read of entry `Entries` reaches the datapath only for a history lane, whose posterior is ignored, so no test at a port can kill it. A SymbiYosys miter of two copies of the reduced core (32 lanes, W 2, the message memory and check tree cut out, active lanes' entries below `Entries` assumed) passed its base case, but its induction step did not end within 10 minutes in two attempts, and a miter over the whole engine did not get through the front end in 20 minutes. It is listed in `dv/known_failures.txt`, so `make mutants` reports it without failing.
- M31 (`fbp_ram_1r1w`) is proved equivalent only at the single-row tiled sizes of the builds, other than 640 x 14 and 640 x 16, where the changed line does not elaborate (see the Mutants guide in `dv/mutants/`). M19 and M20 (`fbp_graph_walker`) are waived, the two rows allowed. M18, M21, M26 and M27 are proved equivalent with a SymbiYosys miter rather than eqy, because eqy compares reset values, and M21 only under the commit unit's rule for the length of a result packet.
- The worst-case tests flip one check in the last round of every window so that no job converges, rather than sending dense random syndromes, because dense syndromes make the set of allowed records too large to list. Engine time does not depend on the syndrome.
- At the sampled error rate few full-size windows converge within the guaranteed iterations, so the full-size tests exercise early convergence little.
- Top-level records do not show the message width, so only the engine vectors check widths 5, 7 and 8 bit for bit.
- The top-level syndrome check covers only the checks of a normal job's committed rounds, because a result carries only those decisions; a final job is covered whole.
- The data-qubit part of phenomenological noise gives detectors of degree 42 (honeycomb) and 30 to 36 (color code), beyond the check degree of 12, so profiles and accuracy runs use measurement-flip noise only.
- Min-sum rarely converges when an error lies in the last window slot (honeycomb) or the last four (color code), because mechanisms there share columns inside the window, so most records at realistic error rates carry `failed` and use their whole budget.
- One patch's packets closer than ten cycles apart can fault it with `SHARE`, a limit stated in the interface chapter.
- The RAM wrappers' range assertions have no reset qualifier, so a testbench must hold reset before the first clock edge. The reset checks of the frame port, the register port, the elastic buffers, the profile store and the top share one checker (`fbp_reset_check`), which starts after the first clock edge.
- CI took 55 min 2 s at `JOBS=8` on a clean clone, past the 30 minutes aimed at, after two attempts (46 min 11 s before the second, 36 min 22 s after it, before this release's last tests were added). The test step is the longest, because the default top-level build with coverage compiles for about 20 minutes before its runs start, and the proofs beside it take 54 minutes at the low priority (`make ci`).
- The proof checkers run bound into the top-level tests under Verilator in every run, and under the commercial simulator only in the six tests of its properties row above. The simulator runs ten of the 48 top-level tests and the gate-level runs, not the whole list (make targets in the Tools guide).
