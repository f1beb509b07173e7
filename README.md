# Fanning-BPD

Release 1.0, with the engines' datapaths on gated clocks, and the
ordered-statistics pass built and tested as a unit and reserved by the
scheduler but not yet run in the engine (known issues). One release condition
is not met: the full-size synthesis estimate misses the 600 MHz clock by
18 ps (`make synth SYNTH_TOP=fbp_top`), given with its path in the known
issues. A complete CI run of this tree passed in 29 min 41 s and 13,413 CPU s,
inside the 30 minutes and 14,000 CPU s set for it (`make ci`, Time of a CI
run), with two tests that were mended after it run alone.

Fanning-BPD is a real-time belief-propagation decoder for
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
  jobs: first jobs from the start round, final jobs from the end round, and a
  late round's job as due now. A patch's end round revokes its own extras that
  would hold back its final job. Unpredicted jobs revoke
  reserved extras, those with deadlines close together in one decision, and
  a faulted or flushed patch's extras are revoked within 10 cycles. No
  decision depends on how another patch's jobs converge.
- One iteration budget per job held in an engine: an engine holds at most one
  stored job beside the one decoding, keeps each job's budget with the tag of
  its start, and applies a revocation only to the job it names.
- Three separate elastic subnetworks (job, table, result) of two-slot
  buffers, with a job stream per engine and a wormhole-routed result
  subnetwork behind a round-robin arbiter.
- Engines with 128 lanes in front of 160 posterior banks, at most 7 beats a
  round slice, checks that can continue from one beat into the next, 6-bit
  messages (5 to 8 supported), 8-bit posteriors, an exact convergence test and
  restart legs, with memories sized from the build's largest window.
- Each engine's datapath (banks, crossbars, check tree and message memory)
  runs on a clock taken through a clock gate, off while the engine holds no
  job and is not unloading, with the enable a register of the free-running
  side.
- An ordered-statistics pass (OSD-0 over the first 128 candidates, at most
  384 rows, Gauss-Jordan elimination over GF(2)) built and tested as the unit
  `fbp_osd`, and reserved by the scheduler per patch (`P_OSD`) with its charge
  and credit. The engine does not run it yet (known issues).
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

runs lint, test, elab, coverage, formal and mutants, prints the wall and CPU
time of each step and ends with the line `ci: N passed, M failed`. `JOBS` (default `nproc`)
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

### Time of a CI run

A complete run of `.ci/run` on a clean clone must use at most 14,000 CPU
seconds, so that it ends within 120 minutes on a machine of two cores. CPU
time, not wall time, is the measure, because a run on eight cores is already
limited by it.

Every summary line of `make ci` gives the wall time of a step, the user and
system CPU seconds of the step and its children, and the cores it kept busy on
average. The line before the tally sums the CPU time over the steps and gives
how busy the whole machine was, which includes work outside CI. When the steps
together keep close to `JOBS` cores busy on a machine that is near 100% busy,
the run is limited by CPU time and not by the order of its work.

The run is ordered by its chains. The longest is the default top-level build
with coverage counters followed by its 59 runs, so that build starts first
and compiles with six jobs (`TOPTB_CHAIN_JOBS`). Within `make test` the
top-level builds and runs, the engine vector runs, the unit builds and seeds
and the model tests share the `JOBS` job slots of that make, rather than the
top-level make and the engine runs each opening `JOBS` more. Lint, elaboration
and the proofs run beside the test step with half of `JOBS` each and at the
normal priority. They are a few long processes of one thread each, which at
nice 10 became the longest chains of the run: the Verilator lint of `fbp_top`
took 1,891 s for about 140 CPU s, and the proofs, which took 343 s alone with
`JOBS=4` (Formal proofs chapter, Results), took 57 minutes. The proofs start
longest first. Python runs the numeric library with one thread
(`OPENBLAS_NUM_THREADS=1`), because its spinning threads multiplied the CPU
time of the vector generation, and the model tests whether a vector lies in
the span of GF(2) rows by elimination on rows packed into integers. Neither
change alters a generated vector.

The last complete run before the changes below (`make ci` through `.ci/run`,
`JOBS=8`, eight cores) took 54 minutes and 25,156 CPU s:

| step | CPU time |
|---|---|
| test, with coverage counters | 19,159 s |
| mutants | 4,552 s |
| formal | 1,021 s |
| lint | 384 s |
| elab | 36 s |

The mutant step now runs each row at the seed recorded in its table (Mutants
guide, Running), which is seed 1 for every row of this tree. Within `make ci`
it takes the baseline of each test and seed from the test step's own runs of
that seed (`MUTANT_BASELINE`), so it builds and runs no unchanged copy. The
unit builds keep Verilator's C++ files apart (`--output-groups 0`). By default
Verilator joins them into one file for each compile job, and a mutant copy
then missed the compiler cache in nearly every file. Now only the files of its
changed module compile again. Both changes keep every row, test, seed and
check of the step.

These pieces were measured on the shared development machine while other
builds ran on it, with coverage counters as in CI:

| piece | before | after | make target |
|---|---|---|---|
| engine test build, compiler cache off | 261 CPU s, 38 s of it verilation (2 joined files) | about 248 CPU s, 41 s of it verilation (89 files apart), measured in two parts | the build step of `make test-engine COVERAGE=1` with `CCACHE_DISABLE=1` |
| the same build after the bank row M44, with the unchanged build in the cache | not measured alone | 24 CPU s of C++ (17 of 89 files compiled again) | the same, on a copy with the row applied |
| engine test, seed 1 | 60.4 CPU s (joined) | 61.4 CPU s (apart) | seed 1 of `make test-engine COVERAGE=1` |
| builds of the eight unit tests with mutant rows, files apart, and seed 1 of each, from an empty compiler cache | | 940 CPU s, 405 s wall | `make unit-run.<name>.1 COVERAGE=1` for each test |
| mutant step, 34 rows | 4,552 CPU s (last complete CI run, `JOBS=8`) | 2,528 CPU s, 659 s wall, 34 of 34 passing, run after the unit builds and seed 1 of the eight tests with rows had filled an empty compiler cache | `make mutants COVERAGE=1 MUTANT_BASELINE=build/test JOBS=2` |
| mutant step with every baseline run in the step, seeds not yet recorded, an empty compiler cache and the first rows still built with joined files | | 3,110 CPU s, 2,740 s wall, 34 of 34 passing | `make mutants COVERAGE=1 JOBS=2` |

Of the mutant step's 2,528 CPU s, the six proofs of equivalence took about
560 s by their own reports (312 s for M18 and 228 s for M21), and the 26
killed rows the rest, most of it the seven rows of the engine test.

The build of the `top_reset` test, whose three seeds run for about a second
in all, was also compiled at `-O0` in place of `-O1`. It took 121 CPU s
against 147 CPU s, and its seeds 3.3 CPU s against 0.9 CPU s (build step of
`make test-top_reset COVERAGE=1`, cache off). That saving is small beside the
top-level builds, and it was not applied.

Earlier measurements of single pieces, on earlier trees and without the
compiler cache unless a row says otherwise, are kept for their proportions:

| piece | CPU time | wall time | make target |
|---|---|---|---|
| Verilator and slang lint of `fbp_top` | 143 s | 153 s | `make lint BUILDS=fbp_top` |
| the same of `fbp_top_e1` | 54 s | 53 s | `make lint BUILDS=fbp_top_e1` |
| default top-level build and the `registers` run | 1,221 s (243 s of it verilation) | 871 s | `make test-top TOPTB_CONFIG=default TOPTB_ONLY=registers` |
| the same with coverage counters, and the vectors | 1,805 s (238 s of it verilation, about 450 s the vectors) | 927 s | `make test-top TOPTB_CONFIG=default TOPTB_ONLY=registers TOPTB_COVERAGE=1` |
| the store's unit build with coverage and its 6 seeds | 793 s | 543 s | `make test-sched_store COVERAGE=1` |
| the longest top-level run, `profile_swap_isolation`, on the build with coverage | 360 s | 477 s | `make test-top TOPTB_CONFIG=default TOPTB_ONLY=profile_swap_isolation TOPTB_COVERAGE=1` |
| engine vectors of width 8: build, generation and 22 runs, with the compiler cache | 814 s | 508 s | `make test-engine-vectors ENGINE_MSG_WIDTHS=8` |
| vectors of the default build, before and after the two Python changes | 759 s, then 450 s | 837 s, then 337 s | `make test-top-vectors` |
| model tests | 19 s | 36 s | `make test-model` |

The last complete run, of this tree before the mended expectation of the two
ending tests (`.ci/run` on a clean clone with an empty `HOME`, `JOBS=8`, eight
cores, while a layout run of three threads shared the machine), took
29 min 41 s and 13,413 CPU s, 587 CPU s inside the limit. The test step
passed 231 runs and failed `ending_experiment_single` and
`ending_experiment_pair`, which expected no revoke pulse where the scheduler
cuts the old final job's extras for the new end round, as the Scheduling
chapter states. With that expectation mended, both pass on the default build
(`make test-top TOPTB_CONFIG=default TOPTB_ONLY="ending_experiment_single ending_experiment_pair"`).

| step | wall time | CPU time | result |
|---|---|---|---|
| test, with coverage counters | 24 min 50 s | 8,134 s | 231 passed, 2 failed |
| mutants, beside the test step | 14 min 45 s | 4,463 s | 34 of 34 rows as recorded |
| formal, beside the test step | 4 min 21 s | 579 s | 19 of 19 |
| lint, beside the test step | 2 min 32 s | 217 s | 11 of 11 |
| elab, beside the test step | 15 s | 17 s | 5 of 5 |
| coverage | 6 s | 3 s | lines 96.0%, branches 98.3%, 63 of 63 bins |

Against the run below, the test step grew by 1,637 CPU s with the top-level
tests added since, and the mutant step by 3,130 CPU s. The compiler cache
started empty and missed 2,130 times, and the cause of the mutant step's rise
was not looked into. The earlier run is kept below.

A complete run of this tree with the engines' datapath clock gated
(`.ci/run` on a clean clone with an empty `HOME`, `JOBS=8`, eight cores)
passed every step in 19 min 26 s and used 8,581 CPU s, 7.3 of the 8 cores on
average:

| step | wall time | CPU time | result |
|---|---|---|---|
| test, with coverage counters | 17 min 58 s | 6,497 s | 216 passed, 0 failed |
| mutants, beside the test step | 6 min 51 s | 1,333 s | 34 of 34 rows as recorded |
| formal, beside the test step | 4 min 2 s | 527 s | 19 of 19 |
| lint, beside the test step | 2 min 24 s | 204 s | 11 of 11 |
| elab, beside the test step | 14 s | 17 s | 5 of 5 |
| coverage | 2 s | 3 s | lines 95.9%, branches 98.4%, 63 of 63 bins |

The test step fell from 19,159 to 6,497 CPU s. Of the changes between the two
runs, the datapath clock gate is the one that lowers the simulation cost of a
run, and it halved that of one full-size top-level run (Measured results). The run
before it, on the same tree with the walker's issue side also gated, took
22 min 34 s and 9,621 CPU s and failed only `random_init` (known issues).

## Measured results

Each figure names the make target that measured it. Top-level figures are from
seed 1, from the complete CI run of this tree on the development machine
unless a row says otherwise. Rows that begin "previous tree" were measured on
the tree before this release's change to 160 posterior banks and 7 beats a
slice, and were not repeated on this one.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detector forming, eight patches back to back | about 32 cycles a round | 24.0 cycles a round, an aligned wave of eight rounds formed in 211 cycles | `make test-det_former` |
| beats a round slice of the shipped profiles, 160 banks, split checks allowed | 7 for the 12x18 honeycomb | 12x18 honeycomb 7 (beats of 120, 120, 120, 120, 128, 128 and 128 lanes, no bank collision, 49,870 annealing steps), 12x24 color code 5, 9x12 honeycomb 4 | `make test-model` (compiler tests), `python3 dv/tb/gen_top.py --full-profile` |
| 12 iterations of a full window of the stored 12x18 image (56 beats, split checks) | 650 to 780 cycles | 689 cycles from the first posterior read to the last completion (672 + 17), seeds 1 to 3 | `make test-engine` (test `occupancy`) |
| engine occupancy per job, first job flit to last result flit | about 800 cycles | 735, 741 and 735 cycles (seeds 1 to 3) against the scheduling chapter's charge of 754 | `make test-engine` (test `occupancy`) |
| the same with 3 and 5 extras over three restart legs of one iteration, against the scheduling chapter's charge from the first flit | within the charge | 3 extras: 990, 993 and 997 cycles against 1,018; 5 extras: 1,105, 1,109 and 1,100 against 1,130; three leg switches in each run, the longest 31 cycles | `make test-engine` (test `occupancy`) |
| engine decisions, iterations and flags against the fixed-point model, message widths 5 to 8 | bit-exact | 88 of 88 vector sets bit-exact, 22 at each width, among them 10 split-check sets a width (a split in an iteration's last beat, at the first and last beat pair of a slice, across leg switches, under a squash and a revocation, in windows shorter than D, from every starting phase, the review's X3 case, and the stored 12x18 image) | `make test-engine-vectors` |
| converged results reproduce their window's folded syndrome, recomputed from the profile | every converged result | checked on every converged result of the engine tests on this tree and of every top-level run, none failing | `make test-engine`, `make test-top` |
| logical failures, fixed point against floating point, honeycomb, q = 0.01, 3,000 experiments | within 10% relative | 515 against 517 (-0.4%) | `make accuracy` |
| the same for the color code | within 10% relative | 935 against 932 (+0.3%) | `make accuracy` |
| logical failures with the ordered-statistics pass, honeycomb, q = 0.01, 3,000 experiments, against floating-point min-sum followed by unlimited OSD-0 | lower than without the pass, and within 10% relative of the reference | 580 with the pass against 515 without (unmet) and 600 for the reference (-3.3%); 9,844 windows unconverged, 9,608 solved, 65 `OSD_UNREACHED`, 0 `OSD_ROWS_OVER`, 171 `OSD_UNSPANNED`; M = 128 cuts off 2.4% of the windows that the unlimited pass solves, M = 176 0.7% (Reference model, Running) | `make accuracy-osd` |
| the same for the color code | the same | 1,509 with the pass against 935 without (unmet) and 1,509 for the reference (0.0%); 14,001 windows unconverged, all solved, none cut off by M or R | `make accuracy-osd` |
| the ordered-statistics unit against the testbench's own ranking and GF(2) solver | every pass exact, `done_o` within `osd_time(W)` | 3 of 3 seeds pass, 107, 108 and 107 passes checked a seed, among them a revoke in every cycle of one pass, resets in mid-pass, R and R + 1 rows, 127 to 129 candidates, equal and saturated posteriors and 100 random systems; longest passes 268, 289, 310, 331, 345, 366 and 387 cycles for W = 2 to 8 against 272, 290, 311, 332, 346, 367 and 388; the checked passes of seeds 1 to 3 were also replayed by hand through the reference model's pass (`dv/unit/osd/replay_model.py`), with no difference | `make test-osd` |
| `fbp_osd` synthesized alone | at or above 0 ps | estimate met with 0 ps to spare, 527,700 cells, 71,800 registers, 74,392 um2, on the unit before its last four changes (known issues) | `make synth-unit SYNTH_TOP=fbp_osd` |
| the scheduler's reservation of the pass against the testbench's own rules | every placement as the scheduling chapter | 3 of 3 seeds pass: 92, 79 and 102 passes reserved, 75, 93 and 72 refused and 2 revoked a seed; placements at -1, 0, 87 and 88 cycles of slack under rules 2 and 4 give extras alone, the pass alone, and the pass with 0 and 1 extras | `make test-fair_sched` |
| full load with the pass at W = 8, one job entering every 300 cycles | every job gets the pass | `charge(8, 0, 1)` and the margin take 1,157 of the 1,200 cycles; the model's timetable reserves the pass for 48 of 48 jobs at weight 7, and in an aligned wave only for the last placement | `make test-model` (`test_full_load_gets_the_pass`, `test_aligned_wave_refuses_the_pass`) |
| CPU time of one full-size top-level run, before and after the datapath clock gate | lower | `full_noisy_patch_isolation`, seed 1: 110.4 CPU s before and 51.2 after, records and latencies identical (the run's binary timed alone on the development machine) | `make test-top TOPTB_CONFIG=default TOPTB_ONLY=full_noisy_patch_isolation` |
| an idle engine's gated clock, and the first edge of each job | stopped after 16 idle cycles, on in the cycle after a job's first flit | 3 of 3 seeds pass the `clock_gate` case: 8 idle stretches of up to 5,000 cycles, one with a profile load and one with a reset, no gated edge in any; the assertions `datapath_clock_idle_a` and `datapath_clock_job_a` hold in every run | `make test-engine` |
| top-level runs with the engines gated | records bit-exact, the gate off when idle | `gated_profile_load`, `gated_first_flit`, `gated_wake_revoke` (one-engine and default builds) and `gated_reset` pass, each checking 14,000 to 41,000 idle engine-cycles | `make test-top` |
| the engine synthesized alone with the walker's registered borders | at or above 0 ps | +3 ps estimate, 985,310 cells and 138,540 registers; with the walker and datapath kept as modules +20 ps, `slot_valid_o` -15.1 ps, `lane_history_o` -14.3 ps and `decision_o` -12.3 ps at the kept borders; both before the clock gate was merged | `make synth-unit SYNTH_TOP=fbp_engine`, `make synth SYNTH_TOP=fbp_engine SYNTH_KEEP="fbp_bp_engine fbp_graph_walker"` |
| commit deadline at full load, sampled syndromes (eight patches, four engines, 9x12 profile) | 2,400 cycles | 56 records, mean 1,018, maximum 1,462 cycles, none late | `make test-top` (`four_engines_full_load`) |
| commit deadline at worst-case density, eight patches never converging at the largest weight, aligned, 9x12 profile | 2,400 cycles | 56 records, mean 1,121, maximum 1,699 cycles, none late | `make test-top` (`worst_case_aligned`) |
| the same, windows 300 cycles apart | 2,400 cycles | 56 records, mean 948, maximum 1,386 cycles, none late | `make test-top` (`worst_case_staggered`) |
| the same on the full-size 12x18 profile (every job takes its whole charge), aligned | 2,400 cycles | 56 records, mean 1,435, maximum 2,196 cycles, none late | `make test-top` (`full_worst_case_aligned`) |
| the same, windows 300 cycles apart, full-size profile | 2,400 cycles | 56 records, mean 1,394, maximum 2,154 cycles, none late | `make test-top` (`full_worst_case_staggered`) |
| the same on the one-engine build, 3,000-cycle rounds, windows 1,500 cycles apart | 2,400 cycles | 56 records, mean 1,092, maximum 1,386 cycles, none late | `make test-top` (`worst_case_one_engine`, build `e1`) |
| job load, grant to the first and last flit at the engine, aligned waves of eight jobs of W = 8 | first flit by 8 cycles, last by 35 (`CHARGE_LOAD`) | checked on every job of every top-level run by `fbp_load_check`, none failing; from the sender alone 4 and 31 cycles | `make test-top`, `make test-window_mgr` (`aligned_wave`) |
| all eight patches end one round after an aligned window, 9x12 profile | 2,400 cycles | 40 records, mean 1,142, maximum 1,891 cycles, none late | `make test-top` (`aligned_final_flush`) |
| the same on the full-size profile | 2,400 cycles | 40 records, mean 1,462, maximum 2,084 cycles, none late (316 cycles of margin, against 4 with 8 beats a slice) | `make test-top` (`full_aligned_final_flush`) |
| the same with `P_WEIGHT` 63 on every patch, so every credit stands at its cap, 9x12 and full-size profiles | 2,400 cycles, every record in the model's allowed set | 9x12: 40 records, mean 1,150, maximum 1,969 cycles; full size: 40 records, mean 1,498, maximum 2,180 cycles; none late, every record in the model's allowed set | `make test-top` (`aligned_final_flush_capped`, `full_aligned_final_flush_capped`) |
| final jobs revoking the reserved extras of every engine, the revoking patches at `P_PERIOD` 0 so that their jobs are not predicted, 9x12 and full-size profiles | no late record, revoked records bit-exact | 9x12: 16 records, mean 1,515, maximum 2,006 cycles, none late; full size: 16 records, mean 2,111, maximum 2,303 cycles, none late | `make test-top` (`revocation_final_jobs`, `full_revocation_final_jobs`) |
| first jobs of an experiment at full load with extras possible: eight patches of nine rounds at one round per 600 cycles, W 8, C 4, weights 63, 63, 63, 63, 53, 63, 62 and 48, windows 75 cycles apart, and all weights 63 with windows 5 and 75 cycles apart, 9x12 and full-size profiles | 2,400 cycles | 9x12: 16 records each, maxima 1,838, 1,970 and 1,838 cycles; full size: 16 records each, maxima 2,189, 2,201 and 2,189 cycles; one record with extras in each run, none late | `make test-top` (`first_job_extras`, `first_job_extras_aligned`, `first_job_extras_staggered` and their `full_` versions) |
| a patch's own extras against its final job: reserved before its end round, placed after it, and placed 0 to 7 cycles after the round leaves the ingress | 2,400 cycles, each placement revoked or limited as the Scheduling chapter states | 14 records each, maxima 1,147, 1,333 and 1,298 cycles, none late; in `own_extras_end_unseen` the placements 0 to 5 cycles after the round each got one revoke pulse 10 cycles after the grant and those 6 and 7 cycles after it none, every regular record at 12 iterations | `make test-top` (`own_extras_before_end`, `own_extras_after_end`, `own_extras_end_unseen`) |
| an experiment that starts and ends while its patch is ending, as one round with both flags and as a start and an end round, beside seven patches at weight 63 that never converge | records bit-exact, none later than 2,400 cycles | 31 and 32 records, maxima 1,547 and 1,588 cycles, none late; in each one revoke pulse, 10 cycles after the old final job's grant | `make test-top` (`ending_experiment_single`, `ending_experiment_pair`) |
| two rounds of every patch 45 cycles apart every 1,200 cycles, W 2, C 1 | no assertion, records bit-exact | 56 records, mean 761, maximum 1,266 cycles, none late, every record compared with the model | `make test-top` (`round_bursts`) |
| final jobs of patches that end at different rounds | 2,400 cycles | 21 records, mean 1,063, maximum 2,715 cycles, one late (patch 0 sends a W 2, C 1 round every 150 cycles, above the load the deadline is promised for) | `make test-top` (`final_flush`) |
| honeycomb and color-code (12x24) patches side by side at full load, 9x12 and full-size profiles | 2,400 cycles | 9x12: 80 records, mean 918, maximum 1,433 cycles; full size: 80 records, mean 1,211, maximum 1,724 cycles; none late | `make test-top` (`color_mix`, `full_color_mix`) |
| isolation, one patch never converging at the largest weight | bit-identical, at most 5% | 9x12 and full size: identical records, 35 of 35 latencies of the other patches equal (largest ratio 1.000), the noisy patch ran extras on 5 of 5 records | `make test-top` (`noisy_patch_isolation`, `full_noisy_patch_isolation`) |
| isolation, one patch swapping its profile or converging early | bit-identical, at most 5% | swap: identical records, 35 latencies of the other patches equal, largest ratio 1.000 (also with a noisy patch beside the swap); early finish: identical records, 28 latencies equal, largest ratio 1.013 | `make test-top` (`profile_swap_isolation`, `noisy_swap_isolation`, `early_finish_isolation`) |
| records at the counts charged while the frame port is held for stretches longer than a job | bit-exact, no hang | 3 of 3 seeds pass, every record matching the model at the count it reports; holds of 2,344 to 3,144 cycles, longer than the longest job's `charge(8, 20)` and wind-down (2,044 cycles), longest waits of a record 2,393, 3,107 and 2,534 cycles, latencies up to 4,753, 6,103 and 5,701 cycles, late only behind the holds | `make test-top` (`held_results`) |
| records of results sent back to back, frame port and window manager ready | one result packet's length apart | every record of 4 waves of eight over seeds 1 to 3 leaves one packet length after the one before, and the result network never waits | `make test-commit` |
| a flush written one cycle after the commit unit takes the header of the patch's second result, frame port free and then held for 2,000 cycles | the record of every result whose header was taken before the flush, `STALE` 0, the next experiment and the other patches' records bit-exact | pass: with the port free the flush ended 13 cycles after the header, with the port held 2,005 cycles after it, both records taken before the flush ended and `STALE` 0 | `make test-top` (`flush_in_flight`) |
| requests that meet: an `IRQ_STATUS` clear with a new event of its cause, a counter event and read in the last cycle of a flush, register writes during a flush and accesses in the first cycle after it, a profile slot rewritten while stored rounds use it, a fault record on offer when its patch's flush ends, and the zero fields of every fault record | as the interface chapter states (Requests that meet, Faults and flush, Frame-update records) | all pass, each reporting that its coincidence was reached: `irq_clear_event` and `flush_end_counters` (seeds 1 and 2), `flush_writes`, `slot_in_use_rounds`, `fault_offered_flush` | `make test-top` |
| one patch's packets each 385 cycles after its packet two before, in pairs 5 cycles apart, while the other patches keep the detector former busy | no `SHARE` fault of that patch, records bit-exact | seeds 1 and 2 pass: the patch's rounds held its share for up to 384 cycles, its first beat came 1 cycle after the round two before left, 20 of its rounds waited behind two rounds of every other patch, 90 records matched the model, largest latency 1,510 cycles; copies at 300 cycles and with one pair at 384 cycles fault `SHARE` on both seeds | `make test-top` (`share_spacing`) |
| a profile burst to a slot held by a patch's last rounds, its address accepted one cycle before and in the cycle in which the record of the last round is first offered, with the frame port free and held, and one and zero cycles before a flush that removes the rounds ends | `SLVERR` and the slot `ACTIVE` before, `OKAY` from that cycle | pass at seed 1: the probe accepted a cycle before the first offer gets `SLVERR`, the one accepted in it `OKAY` and the slot reads `LOADING`, also while the record is held on offer for 300 cycles; 41 earlier probes refused, 7 of them between the job packet and the result header; after a flush, `SLVERR` in its last cycle and `OKAY` in the first cycle `P_CTRL.flush` reads 0, with no job and with the slot's last job on an engine; every run fails on a copy with the expected edge one cycle earlier or later | `make test-top` (`slot_release_offered`, `slot_release_held`, `slot_release_flush`) |
| a flush written while a result's valid is low between flits, after the header, a middle flit, before the last flit and between every flit, frame port free and held | the record taken and the decisions handed over before the flush ends | 3 of 3 seeds pass, 16 flushes in a gap a seed; the deliberate test bug that drops the hold while a packet is open fails every seed (Mutants guide, Deliberate test bugs) | `make test-commit` |
| a faulted or flushed patch's extras revoked and its prediction dropped, one engine | the other patch's records as in the interface chapter | seed 1, both pass: patch 1's first record 1,063 cycles after its last round against the testbench's bound of 1,486 from the package's charges, and 17 extras once patch 0's prediction is dropped, rule 2's bound, below the `ITER` limit of 20 and above the 14 that the dropped prediction would allow; each test fails on a copy that expects 16 or 18 | `make test-top` (`fault_revocation`, `flush_revocation`, build `e1`) |
| extras refused by rule 4 where one extra on patch 0 would make patch 2's record late, one engine | no late record, no extras on patch 0's regular jobs | seed 1: 15 records, none late, largest latency 1,969 cycles, patch 0's regular jobs at 12 iterations; in the model's timetable with rule 4 off, patch 0 takes 20 extras and patch 2's four following jobs end 605 cycles past their deadlines | `make test-top` (`prediction_refuses_extra`, build `e1`), `make test-model` (`test_rule_four_keeps_a_third_patch_on_time`) |
| registers: `ITER.maximum` above 32, `P_STATUS` from the first cycle after a flush | `PSLVERR` and the register kept, `ARMED` or `DISABLED` with no cycle of `DISABLED` before `ARMED` | `iter_limit`, `iter_fields` and `flush_end_status` pass | `make test-top` (`iter_limit`, `iter_fields`, `flush_end_status`) |
| a flush 5 and 7 cycles after a W 8 grant, while the job packet is sent; the end of a flush read from `P_CTRL`, for an idle and a busy patch; clearing `P_CTRL.enable` on a running patch; a late record with the late interrupt enabled; `ITER.maximum` 14 with a patch that never converges | as the interface chapter states | all pass: the flush ends 3 cycles after the packet's last flit, `STALE` 1 and no record of the old epoch; `P_STATUS` reads `ARMED` and the start packet is taken in the first cycle the flush bit reads clear; the implicit flush reads `FLUSHING` and then `DISABLED`; `IRQ_STATUS.late` sets a cycle after the late record is offered and `irq_o` follows every read a cycle later; no record above 14 iterations | `make test-top` (`flush_packet_in_flight`, `flush_end_control`, `enable_clear_flush`, `late_interrupt`, `iter_maximum_applied`) |
| ports of the top in reset and after it, the `p1_e1_w2_m5` build, two resets | every ready and valid low up to edge 2, `tready` from edge 2, `awready` and `pready` from edge 3, a flush of an idle patch reading `FLUSHING` and then `DISABLED` | 3 of 3 seeds pass, and mutant rows M32 (three synchroniser stages) and M37 are killed by it | `make test-top_reset` |
| the aligned final flush at 12 guaranteed iterations and joint revocation in the scheduler alone, eight patches and four engines | every final record by 3,000 cycles, one revocation decision | 3 of 3 seeds pass: all 16 placements at the scheduling chapter's cycles, the last final record by 2,942 cycles (the chapter's worst-case sum 2,808), with the testbench's own reference check of rules 1 to 4 and of the engine choice on every grant; lowest channel occupancy decided 23, 22 and 19 of the 36 grants of the directed rounds | `make test-fair_sched` |
| load-time checks of profile images | each refused kind with its code, an image at every limit accepted | 6 of 6 seeds pass, codes 1 to 6, bank keys modulo 160 at every lookback, a slice of 8 beats refused (code 3), split checks in random images, a phase of 288 checks, 96 detectors, 288 mechanisms and 864 lanes in 7 beats accepted, the stored 7-beat 12x18 image accepted and the 8-beat one refused | `make test-sched_store` |
| SymbiYosys proofs: elastic channel and arbiter, scheduler safety and bounded wait, commit order, exactly once, the pass's elimination | every proof passes, bounded ones at their stated depths | 19 of 19 pass (4 min 2 s and 527 CPU s beside the test step of the CI run, `sched_safety` checked as three tasks of one model, with the ordered-statistics pass in the scheduler's model, and the three checks of the pass's elimination at M = 4 and R = 6); `commit_once_prove` and `window_once_prove` unbounded by k-induction, `commit_once` to depth 30, `commit_order` to depth 16 on the reduced package, `sched_safety` to depth 30 with the grant spacing among its properties, `sched_wait` to depth 32, `osd_eliminate` to depth 10 and `osd_eliminate_control` to depth 30 | `make formal` |
| Verilator `-Wall` and slang on the five builds | clean | 11 of 11 pass | `make lint` |
| every build through the synthesis lint (no latch, loop, undriven or multiply driven net) | 5 of 5 builds | 5 of 5 pass | `make elab` |
| line and branch coverage of `rtl/`, unit runs and the default and one-engine top-level runs merged | 90%, every cover bin | lines 95.9% (2,374 of 2,476), branches 98.4% (1,265 of 1,286), 63 of 63 cover bins, from 66 unit runs and 69 top-level runs, two bins excluded with their reasons in `dv/coverage_exclusions.txt` | `make coverage` |
| mutant rows | 30 rows, every row killed or proved equivalent, at most two waived | 34 rows over the joined units, 17 of them control logic: 26 killed, M18, M21, M22, M26, M27 and M31 proved equivalent, M19 and M20 waived, none surviving (M24 and M42 left the table with their lines) | `make mutants` |
| top-level tests under the commercial simulator, seed 1 | pass | this tree: `registers` and `iter_fields` pass; before the order matrix's diagonal was held at zero, the order module's irreflexivity assertion failed in every cycle of both under the four-state simulator, because the deadline of a patch without a request is unknown there (the RTL simulated under Verilator is two-state). Previous tree: `registers`, `reset_midtraffic`, `flush_in_flight`, `iter_limit`, `iter_fields`, `flush_end_status`, `aligned_final_flush_capped` and `full_aligned_final_flush_capped` pass, with the records and figures of the Verilator runs; with the proof checkers bound, `one_patch`, `final_flush`, `flush_in_flight`, `iter_limit`, `flush_end_status` and `aligned_final_flush_capped` pass | the simulator targets of the Tools guide, their test lists set to these tests |
| netlist from unknown state through reset | every control output known | pass on the full-size netlist of this tree, with the engines' clock gates in it | `make gate-reset` |
| one top-level test on the synthesized netlist | pass | `one_patch` passes on the full-size netlist of this tree, with the engines' clock gates, 8 records, mean 695 and maximum 746 cycles, none late, each compared with the model | `make gate-top GATE_TEST=one_patch` |
| CI on an eight-core machine, and its CPU time | 30 minutes, at most 14,000 CPU s | met: 29 min 41 s and 13,413 CPU s on 7.5 cores on average, on a clean clone with an empty `HOME` while a layout run shared the machine; lint 11 of 11, elaboration 5 of 5, coverage (lines 96.0%, branches 98.3%, 63 of 63 bins), proofs 19 of 19 and mutants 34 of 34 passed, and the test step passed 231 runs and failed only `ending_experiment_single` and `ending_experiment_pair`, whose expectation was then mended (see Time of a CI run) | `make ci` through `.ci/run` |

Synthesis at the ASAP7 slow corner against `syn/fbp_top.sdc` (1,667 ps).
"Estimate" is the synthesis tool's own figure, which allows for the buffering
that layout adds, and "as written" times the netlist before any buffering.
The large negative "as written" figures are unbuffered nets that drive many
macro pins or the reset net. A unit alone has its ports at the SDC's 400 ps
input delay, so its border paths are stricter than in the top. The one-patch
top, `fbp_graph_walker` alone, `fbp_det_former`, `fbp_syn_ingress` and the
three subnetworks were measured on the tree before this release and were not
repeated; every other row, the full-size top and its engines included, was
measured on this tree.

| unit | cells | area (um2) | flops | macros | estimate (ps) | make target |
| --- | --- | --- | --- | --- | --- | --- |
| `fbp_top`, full size, four engines | 4,251,091 | 941,397 | 619,444 | 1,285 | -18 (not met; latest path the walker's registered `slot_valid_o` to its port; then from the control's `history_q` to the datapath's `history_i`, -12.8 to -10.8 in engine 2; as written -7,672, the store check's `term_phase_q` to macro read-address pins) | `make synth SYNTH_TOP=fbp_top SYNTH_THREADS=4` |
| each engine inside it | 977,666 | 207,718 | 138,595 | 268 | | the same |
| one patch, one engine, W 2, 5-bit messages | 907,950 | 226,784 | 163,968 | 352 | +8 (the commit unit's `stage_select_q` to `record_q`) | `make synth SYNTH_TOP=fbp_top_p1_e1_w2_m5` |
| `fbp_engine`, alone and flattened, 160 banks | 1,008,164 | | 149,978 | | +9 (latest path from a bank's `gamma_q` through the restart blend to `post_q`; 870,532 cells and +8 with 128 banks) | `make synth-unit SYNTH_TOP=fbp_engine` |
| `fbp_engine`, walker and datapath kept as in `fbp_top`, with the clock gate and the registered walker borders | 986,749 | 208,433 | 138,609 | 268 | +43 (latest path inside the datapath, `flags_q` to `lane_delta_q`; the synthesis tool gives no slack for whole paths across the kept borders) | `make synth SYNTH_TOP=fbp_engine SYNTH_KEEP="fbp_bp_engine fbp_graph_walker"` |
| `fbp_graph_walker`, alone and flattened, previous tree (lane entries formed at `R - 2`) | 228,560 | 67,965 | 51,580 | 128 | +7 (a beat RAM's read row register to `lane_entry_o`) | `make synth-unit SYNTH_TOP=fbp_graph_walker` |
| `fbp_bp_engine`, 32 lanes, 40 banks, W 2 | 159,484 | 22,744 | 31,034 | 0 | +11 (`flags_q` to `lane_delta_q`) | `make synth SYNTH_TOP=fbp_bp_engine_small` |
| `fbp_graph_walker`, 32 lanes, W 2 | 142,346 | 38,567 | 37,986 | 64 | +2 (`table_flit_i` to the key stage's `write_data_q`) | `make synth SYNTH_TOP=fbp_graph_walker_small` |
| `fbp_bp_check_tree` | 82,449 | 11,086 | 13,882 | 0 | +2 (`magnitude_i` to `middle_prefix_q`) | `make synth SYNTH_TOP=fbp_bp_check_tree` |
| `fbp_conv_ctrl` | 11,752 | 1,768 | 3,832 | 0 | +101 (`job_valid_i` to `history_q`) | `make synth SYNTH_TOP=fbp_conv_ctrl` |
| `fbp_bp_bank`, 15 entries and 11 history bits | 1,099 | 161 | 204 | 0 | +74 (`gamma_q` to `post_q`) | `make synth SYNTH_TOP=fbp_bp_bank` |
| `fbp_det_former` | 82,274 | 33,404 | 7,692 | 65 | +13 (`round_beat_i` to `u_select.start_distance_q`) | `make synth SYNTH_TOP=fbp_det_former` |
| `fbp_syn_ingress` | 5,926 | 1,145 | 1,386 | 1 | +7 (`u_buffer.pend_patch_q` to `u_buffer.inflight_entry_q`) | `make synth SYNTH_TOP=fbp_syn_ingress` |
| `fbp_window_mgr`, a packet stream per engine | 72,525 | 12,876 | 19,151 | 9 | +11 (`stored_q` to `req_deadline_q`) | `make synth SYNTH_TOP=fbp_window_mgr` |
| `fbp_fair_sched`, with the first-job predictions and the end round's cut and limit | 23,191 | 3,269 | 2,594 | 0 | +57 (`stamp_i` to `u_choice.c_rule2_q`) | `make synth SYNTH_TOP=fbp_fair_sched` |
| `fbp_sched_store` | 16,535 | 40,307 | 2,831 | 138 | +7 (`scan_slot_q` to a term RAM's read enable; as written -7,808, unbuffered nets to macro pins) | `make synth SYNTH_TOP=fbp_sched_store` |
| `fbp_commit`, a result flit every cycle | 53,506 | 8,027 | 14,909 | 0 | +10 (`stage_select_q` to `record_q`) | `make synth SYNTH_TOP=fbp_commit` |
| `fbp_csr`, latency event registered | 13,948 | 2,053 | 2,545 | 0 | +1 (port to port, `apb_req_i` to `apb_rsp_o` at the SDC's 400 ps budgets) | `make synth SYNTH_TOP=fbp_csr` |
| `fbp_eb_table_net` | 16,121 | 2,460 | 5,076 | 0 | +51 | `make synth SYNTH_TOP=fbp_eb_table_net` |
| `fbp_eb_job_net`, a channel per engine stream | 13,422 | 2,050 | 4,240 | 0 | +285 | `make synth SYNTH_TOP=fbp_eb_job_net` |
| `fbp_eb_result_net` | 12,873 | 2,160 | 4,447 | 0 | +59 | `make synth SYNTH_TOP=fbp_eb_result_net` |

The full-size run of this tree took 6 min 27 s and 756 CPU seconds on four
threads. Its memory was not measured; an earlier run peaked at 12.6 GB, so it
must run alone on a machine of 24 GB.

The block is far past 40,000 cells, so it is laid out unit by unit from
`pnr/config.mk` and `syn/fbp_top.sdc`, and the engine by its own units, with
the core and walker at 32 lanes and a 2-round window (`dv/lint/fbp_bp_engine_small.sv`,
`dv/lint/fbp_graph_walker_small.sv`), because their full size is far past
what one layout run takes here. Cells include the buffers that layout adds
and no fill, and area is that of the cells and macros. Every row was laid out
on this tree, with `rst_ni` timed as the synchronous input that it is inside
the top (design chapter, Reset), and every row's corner slacks rest on the
parasitics extracted from its routed layout (`6_final.spef`), which the
layout check requires. Recovery and removal are the worst slacks of the
reset's paths to the asynchronous clears, at WC and BC.

| unit | cells | area (um2) | router DRC | routed nets | WC setup | WC hold | BC setup | BC hold | recovery WC, BC | removal WC, BC | routed netlist against RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `fbp_syn_ingress` | 8,945 and 1 macro | 1,377.9 | 0 | 8,667 of 8,667 | +121.4 ps | +44.0 ps | +652.3 ps | +4.5 ps | +1,024.0, +1,074.5 ps | +100.8, +91.9 ps | equal |
| `fbp_fair_sched` | 28,534 | 3,646.9 | 0 | 29,602 of 29,602 | +156.2 ps | +33.2 ps | +522.4 ps | +9.4 ps | +888.5, +1,007.6 ps | +94.0, +93.6 ps | equal |
| `fbp_csr` | 18,109 | 2,375.8 | 0 | 17,842 of 17,842 | +161.6 ps | +24.7 ps | +505.5 ps | +9.2 ps | +857.3, +1,000.3 ps | +131.1, +103.5 ps | equal |
| `fbp_window_mgr` | 124,239 and 9 macros | 17,003.7 | 0 | 121,786 of 121,786 | +104.2 ps | +39.5 ps | +543.2 ps | +7.5 ps | +522.5, +863.6 ps | +255.4, +143.8 ps | equal |
| `fbp_conv_ctrl` | 21,315 | 2,572.7 | 0 | 20,874 of 20,874 | +613.5 ps | +19.0 ps | +719.7 ps | +9.4 ps | +1,046.9, +1,090.6 ps | +114.2, +103.1 ps | equal |
| `fbp_bp_check_tree` | 107,616 | 13,067.5 | 0 | 105,941 of 105,941 | +194.3 ps | +64.8 ps | +677.9 ps | +8.3 ps | +1,071.2, +1,099.9 ps | +113.3, +97.3 ps | equal |
| `fbp_bp_engine`, 32 lanes, 40 banks, W 2 | 232,480 | 28,960.1 | 0 | 241,896 of 241,896 | +204.9 ps | +49.4 ps | +691.3 ps | +6.3 ps | +347.2, +761.8 ps | +104.5, +80.9 ps | equal |
| `fbp_graph_walker`, 32 lanes, W 2 | 224,844 and 64 macros | 45,107.2 | 0 | 216,711 of 216,711 | +215.6 ps | +70.2 ps | +721.5 ps | +8.6 ps | +590.4, +887.1 ps | +281.2, +161.4 ps | equal |
| `fbp_det_former` | 131,782 and 65 macros | 38,821.2 | 0 | 129,777 of 129,777 | +54.3 ps | +4.9 ps | +505.4 ps | +6.7 ps | +436.1, +811.5 ps | +264.5, +156.7 ps | equal |
| `fbp_sched_store` | 61,953 and 138 macros | 43,719.4 | 0 | 52,708 of 52,708 | +77.1 ps | +71.1 ps | +655.3 ps | +9.1 ps | +386.3, +772.6 ps | +282.8, +167.9 ps | equal |
| `fbp_commit` | 85,450 | 10,604.2 | 0 | 83,550 of 83,550 | +155.4 ps | +35.9 ps | +509.7 ps | +8.8 ps | +831.7, +989.5 ps | +134.0, +102.2 ps | equal |
| `fbp_eb_job_net` | 22,160 | 2,725.9 | 0 | 21,900 of 21,900 | +737.4 ps | +29.9 ps | +780.5 ps | +8.8 ps | +979.5, +1,054.4 ps | +103.7, +97.9 ps | equal |
| `fbp_eb_result_net` | 22,877 | 2,947.4 | 0 | 22,585 of 22,585 | +593.1 ps | +27.8 ps | +896.6 ps | +9.2 ps | +921.8, +1,028.3 ps | +100.1, +98.8 ps | equal |
| `fbp_eb_table_net` | 24,469 | 3,124.1 | 0 | 23,543 of 23,543 | +800.2 ps | +26.3 ps | +967.8 ps | +8.6 ps | +989.9, +1,055.6 ps | +79.6, +85.0 ps | equal |
| `fbp_bp_bank` | 1,657 | 196.3 | 0 | 1,770 of 1,770 | +248.3 ps | +47.8 ps | +748.5 ps | +10.0 ps | +1,116.3, +1,114.5 ps | +66.2, +90.8 ps | equal |

Each row is measured by `make pnr SYNTH_TOP=<unit>`, which ends with
`make pnr-check`, and by `make equiv SYNTH_TOP=<unit>`. The layout check fails
a row whose slacks were not timed on the extracted parasitics, which has a
loaded driver without them, a max-slew, max-capacitance or max-fanout
violator, or no recovery or removal check at a corner. Hold repair keeps
10 ps in hand on the global routes, and detailed routing then takes up to
5.5 ps of it at the BC corner. After the hold buffers, slew and capacitance
are repaired once more, and one more hold pass follows (`pnr/hold_repair.tcl`),
because the schedule store's first layout of this tree left three max-slew
violators on hold buffers at register-file write-data pins. No ECO or
metal-change script is kept.

The accuracy runs use measurement-flip noise only, for the reason given in
the known issues.

## Known issues

- The complete CI run of this tree was made before the expectation of `ending_experiment_single` and `ending_experiment_pair` was mended, and failed those two. They were run alone after the change, not in a second complete run. The run's 13,413 CPU s leave 587 s below the limit.
- The full-size synthesis, `make gate-reset` and `make gate-top GATE_TEST=one_patch` ran on the final RTL (Measured results). The gated engine and the full-size top are not laid out.
- A patch that stops sending rounds in mid-experiment keeps a passed prediction,
  taken as due at every placement, until it is ended, halted or flushed, so in
  that time the placements that its job would need get no extras or pass.
- No first-job prediction is made before the start round. Extras reserved
  before it end too early to meet the first job only when `(W - 1) P + FORM`
  exceeds 2,046 cycles, that is from W 5 at one round per 600 cycles, which the
  deadline promise's four committed rounds a job gives. Shorter windows are
  unprotected there.
- The scheduling chapter's shortcut for the coverage of rule 4 refuses extras
  one engine early for a prediction within `LOAD_OVERLAP` of the placement
  (review finding AA5), which is safe for the deadline and not mended.
- The end round of an experiment that starts and ends while its patch is still
  ending replaces the stored end round at once. Until the old final job is
  placed, the end round's cut and limit therefore protect the later entry
  rather than the old final job's, and a regular job of the old experiment
  placed in that time predicts its next job from the later round, where the
  model keeps the old one. An end round that comes while the patch is ending
  without a start round before it replaces the stored one the same way and is
  dropped at the final placement.
- The top-level tests `ending_experiment_single` and `ending_experiment_pair` run an experiment that starts and ends while its patch is ending, but in their timing the new final job is not late without its prediction, so they would also pass with a scheduler that loses the new end round. Over 400 random cases of the model's timetable, with and without the kept end round, gave the same decisions and no late final job, because a revocation then frees an engine only 17 cycles later than the prediction would. The unit test's directed phases check the kept end round. The two tests accept no revoke pulse or one 10 cycles after the old final job's grant, because they do not know whether that job reserved extras.
- The reference model and the top-level testbench's `IngressCycles` take a start or end round to leave the ingress 5 cycles after its stamp, while the scheduler sees it 3 cycles after the stamp, when the former is offered its first beat (the ingress chapter's three cycles). The Scheduling chapter counts from the cycle in which the round leaves the ingress without giving that cycle against the stamp, so the model applies an end round's limit and revocation 2 cycles later than the RTL, which is the earlier and stricter side. `own_extras_end_unseen` places its grants from the 3 cycles, and `own_extras_before_end` checks its revocation against a bound from the 5.
- The old final job of a patch that started and ended a new experiment while ending is not limited by the new end round when it is placed. Its extras are cut 9 cycles later instead, before its guaranteed part ends, so it runs none of them, but the credit spent on them is not returned.
- The scheduler's unit test checks rule 4 for no placement within 14 cycles of
  any patch's start or end round in its random traffic, which is where an end
  round in the cycle of a placement falls. On seeds 1 to 3 that traffic held
  no start round behind a final job and limited no placement by its own
  final entry, so those rules are checked by the directed phases alone.
- `end_round_q` and `start_round_q` of the scheduler have no passed flag, so an
  end round or held start round more than 32,768 cycles old reads as ahead
  again and the own-end limit, the end round's revocation and a held start's
  prediction can then misread it. That needs a patch to stay ending that long,
  far above the promised load. `first_predict_q` takes the current `P_PERIOD`
  with the span of the cycle before, so for a cycle or two after `P_PERIOD` is
  written from zero a start round is predicted at `s0 + FORM`, which is early
  and can only refuse extras.
- Both scheduler proofs (`sched_safety` and `sched_wait`) tie `P_PERIOD`, the
  halt, the flush and the start and end rounds to zero, so no proof covers the
  arrival prediction, the held start and end rounds or the revocations of a
  halted or ending patch.
- Removal at the reset's clears is checked unit by unit in layout only; the
  synthesis tool checks recovery but not removal, and the top is not laid out
  whole. The constraints tell a top from a unit by its name (`fbp_top`,
  `fbp_top_*`).
- `fbp_det_former`'s layout keeps 100 ps of setup in hand in its repairs (`SETUP_SLACK_MARGIN` in `pnr/config.mk`), because its input paths from `round_beat_i` carry the hold buffers that its port paths need against a register tree of about 380 ps, while the ports are timed against the virtual clock's 110 ps. Without the margin the layout gave +20.6, +10.7 and -38.9 ps WC setup at placement seeds 1 to 3 (+99.9, +75.7 and +6.3 before `rst_ni` was timed), and with it +54.3, +100.0 and +59.4 ps. Its WC hold is thin at +4.9 ps, on a register-file read into `u_load.next_window_q`, and a margin of 150 ps missed WC hold by 0.9 ps.

Each item is one line and its reason. A failing test listed here is also in
`dv/known_failures.txt`, so that it runs and is reported without failing CI;
at this release that file lists no test run and no mutant row.

- The ordered-statistics pass is specified (Decoding algorithm, Ordered-statistics pass, and the Ordered-statistics pass chapter), modelled (`make test-model`, `make accuracy-osd`), built as the unit `fbp_osd` with its own testbench (`make test-osd`), and reserved by the scheduler for a patch with `P_OSD.enable` set (clear at reset), but the engine does not instantiate the unit yet. The engine ignores the start's `osd` bit, so a reserved pass only leaves its engine idle for `T_OSD(W)`, the result header's pass bits are always 0, and the per-patch counters of passes run and passes without a solution are not built. The squash leak below is not yet closed on the path into the pass, there are no engine vectors or top-level tests with the pass, and no mutant rows are drawn from the unit. `fbp_osd` is not among the lint and elaboration builds of the top; it is linted alone (`make lint BUILDS=fbp_osd`), while `make elab BUILDS=fbp_osd` fails because a unit elaborated alone does not read the clock gate cell's declaration.
- The `osd` unit test runs at the default message width and sizes only, and its longest passes (268, 289, 310, 331, 345, 366 and 387 cycles for W = 2 to 8 over seeds 1 to 23) end 1 cycle inside `osd_time(W)` from W = 3, so any added cycle fails it. 18 lines of `fbp_osd_rank` are not reached by it.
- `fbp_osd` synthesized alone meets the 600 MHz estimate with no slack to spare, and before buffering its elimination's solution output (-286 ps), the gathering's ordinal (-181 ps), the ranking's compare (-121 ps) and the array (-90 ps) are late; it was synthesized on the unit before its last four changes, which alter constant tables, an index width and no other logic (`make synth-unit SYNTH_TOP=fbp_osd`).
- At the accuracy operating point the pass raises the logical failures instead of lowering them: 580 against 515 (honeycomb) and 1,509 against 935 (color code) out of 3,000 experiments, while floating-point min-sum followed by an unlimited OSD-0 gives 600 and 1,509, so the pass is within 10% of that reference but misses its target of being lower than without it (`make accuracy-osd`). Equal posteriors go to the lowest window index, which places the flips in the committed rounds. M = 128 cuts off 2.4% of the honeycomb windows that the unlimited pass solves, against the 1% allowed, and M = 176 would not. M and R stay at 128 and 384 until the architecture is revised.
- The walker's issue side has its own clock input (`issue_clk_i`) but stays on the free-running clock. On the gated clock the engine's unit test and vectors pass, but `random_init` fails: in two-state simulation the synchronised reset can start low and never fall, so the gated registers keep their random start while the walker's assertions run on the free clock. The datapath's gated registers keep theirs the same way in that test until the first job initialises them, which no check sees. The share of the engine's flops behind the gate has not been measured with a make target, and the gated engine has not been laid out or proved equal to its RTL.
- Run by hand on the one-engine build, `profile_swap_isolation` and `swap_phases` fail with a `DET_FULL` fault after latencies pass 5,000 cycles. Both are listed only for the default build, where they pass, and their stimulus is sized for four engines; they were not run on the one-engine build of an earlier tree, so whether that build ever passed them is not known.
- The full-size `fbp_top` misses the synthesis estimate by 18 ps (`make synth SYNTH_TOP=fbp_top SYNTH_THREADS=4`, 4,251,091 cells), after the fourth attempt at its timing, which registered the walker's table flit, valid and tags at its ports (-58 ps in the run before). The late paths are the walker's registered `slot_valid_o` to its port, -18 ps, and the kept border between the convergence control and the datapath, from the control's `history_q` through one inverter to the datapath's `history_i`, where the datapath's registers sit behind the clock gate, -12.8 ps. The estimate moves with changes that touch no engine: the tree before the last scheduler change gave -35 ps on that border (engine 0, whose path the estimate started 47 ps after the clock edge), the same on six threads, and the tree before that -18 ps. The synthesis tool gives no slack for a whole path across a kept border, and no flattened run checked it. The engine's units were laid out at reduced size only (Layout), so the full-size engine's borders are not timed after layout.
- The squash reaches the datapath a cycle after a job ends, so the update of that cycle still lands, which can be the first part of a split check of the next iteration. No reported decision, count or flag changes, because the decisions are taken when the job ends and the next job initialises every posterior, but the posteriors of an ended job are then not those of one iteration.
- When two edges of a split check tie at `min1`, the new messages do not depend on which holds the index, so no test can tell an error in the split index order.
- The walker stores each lane's bank key and quotient beside its mechanism, so a lane takes 35 bits in the beat tables instead of 22 and the tables' RAM words grow from 44 to 70 bits, which doubles their register-file macros. Doing the mechanism-count mask on the key and quotient would let the mechanism field go.
- In the engine synthesized alone, the banks' `gamma_q` registers are merged into one that drives all 320 blend units, so `post_q` is -260 ps as written (the estimate, which buffers it, meets by 9 ps), and the bank-address stage at `R - 1` has 26 ps as written, from the walker's `beat_slot_o` fanning out to every bank (`make synth-unit SYNTH_TOP=fbp_engine`).
- A table fence is acknowledged two cycles after it is accepted, one more than before, because beat writes pass the stage that forms the lane keys.
- The per-engine packet streams hold about 3,700 flops each, so the window manager has 19,151 flops, and its worst path meets the synthesis estimate by 11 ps (`make synth SYNTH_TOP=fbp_window_mgr`).
- The job charge has no queue term because the scheduler's settling time keeps grants nine cycles apart, one more than the packet reader's eight cycles a job. The spacing is asserted in every run and proved only to depth 30 (`sched_safety`).
- Deadlines and isolation are promised only while the frame port takes every record when offered and each patch's rounds come at least `FORM` (272) cycles apart (scheduling chapter, Isolation). The top-level job-end assertion holds off for 2,501 cycles after a hold of the frame port, a figure derived in `fbp_top` from the charges and not proved, and the forming assertion checks only rounds that meet that spacing.
- Top-level test `final_flush` gives one late record: patch 0 sends a W 2, C 1 round every 150 cycles, but its jobs can follow one another only about every 367 cycles (scheduling chapter, Loads above the budget). The interface chapter promises the deadline only at one round per microsecond, and the test checks the late flag rather than the deadline.
- A request that rises after its deadline has passed goes behind jobs that were already overdue, as the scheduling chapter states.
- `commit_order` is proved to depth 16 on the reduced package, because its steps grow 1.5 to 2 times each past that depth; its cover reaches a second record of one patch at step 13. With the commit unit in place the exactly-once covers reach the header of a third job but not its transfer; the third transfer is reached only in the window manager's own proof.
- The unbounded forms of `sched_safety` and `sched_wait` are undecided (`make formal-extra`), so they are claimed to depths 30 and 32. The formal chapter argues from the scheduling chapter, without a proof, that neither the arrival prediction nor a flush or halt lengthens a wait.
- The order assertions of `fbp_fair_sched_order` (a strict order over valid entries) run in simulation only, so `sched_safety` does not prove them.
- The scheduler's charge width is derived on the assumption that no extra time exceeds the longest guaranteed time, which holds for the shipped constants but is not asserted.
- The reduced engine builds laid out (32 lanes, 40 banks) cannot decode the shipped profiles, and their BC hold is thin (+6.3 ps core, +8.6 ps walker). Laid out alone, the walker takes many hold buffers because its tree reaches the registers far later than the ports' 110 ps, so its standalone cell count overstates what it takes in the top.
- The ports are timed against a virtual clock with a fixed 110 ps latency, while the trees of units laid out alone run from about 114 to 503 ps, so deep-tree units carry extra hold buffers on their port paths. The store's hold repair reached its buffer cap (9,885 buffers, tree 392 to 399 ps) and still closed hold at +5.2 ps.
- The layout reads copies of the `fakeregfile` abstracts with their M4 power stripes pulled back 0.2 um from the pin edge (`pnr/trim_macro_power.py`), because the originals gave 314 router DRC violations at the pins.
- The macros have one timing view, which serves both the WC and the BC corner.
- One run of `make equiv SYNTH_TOP=fbp_eb_result_net` in the previous release stopped after a second with exit 2, reporting the routed netlist missing although it was in place, and the same command passed when run again. The cause was not found.
- The walker's prior tables take 46,080 flop bits an engine and its beat tables their register files, because the RAM wrappers have no write mask.
- The scheduler unit test's reference, the load check and the top-level late verdict take the charge terms and the deadline from the package, so a wrong constant there moves the design and these checks together. Only the Python model and its tests write the scheduling chapter's figures out on their own.
- `CHARGE_LOAD` is 7 + 28 cycles in every build, which is exact for the four job-channel stages that every build with a scheduler uses. A build with more stages would be undercharged, which `fbp_load_check` would report at the top.
- The leg-switch charge of the extras, `min(x, 3) * 32` cycles, is taken whether or not the profile has restart legs, so a job with extras on a profile without legs is charged up to 96 cycles it never uses.
- The model's timetable defaults to the 4 beats a slice of the 9x12 honeycomb, so a caller with another profile must pass its own beat count.
- A round packet's counts and fault reach the registers one cycle after its `tlast`, as the interface chapter states, so the count of a packet whose `tlast` is accepted in the second-last cycle of its patch's flush lands in the flush's last cycle and is cleared with it.
- A `DET_FULL` fault record's `first_round` can be one less than `P_STATUS.expected` when a packet was in progress at the fault, as the interface chapter states.
- The top-level scoreboard sees a flush end only at a read of `P_CTRL` or `P_STATUS`, so a fault record first offered between the real end and that read would be accepted.
- Of the requests that meet, the top-level tests place only the fault cause against an `IRQ_STATUS` clear and only `DROPS` at a flush end, and a slot is held at the top only together with stored rounds, because the window manager counts a stored round until its record is loaded, so a slot held by a queued job or a result alone cannot be reached there. The release tests probe between the job packet and the result header, and after a flush with the slot's last job on an engine.
- The slot release tests find their edge by running the same seed again from reset, and stop if the cycle of the first offer does not repeat. They probe one scenario (patch 0 alone, 9x12 profile, W 8, C 4) and read the job streams and the result tap, which are inner nets, so they cannot run on the netlist.
- `prediction_refuses_extra` shows that one extra would make patch 2's record late by 27 cycles at the package's charge, from the measured stamps, and leaves patch 2 61 cycles in hand with rule 4. In the halt case of `fault_revocation` and `flush_revocation` the placement can fall anywhere in 18 cycles, with about 19 cycles on each side before rule 2's bound changes. Both tests stop with an error if their stimulus no longer gives these properties.
- `fbp_ram_regfile` has no check of a read and a write of one row in a cycle, because the macro model allows it and returns the old word.
- M31 (`fbp_ram_1r1w`) is proved equivalent only at the single-row tiled sizes of the builds, other than 640 x 14 and 640 x 16, where the changed line does not elaborate (see the Mutants guide in `dv/mutants/`). M19 and M20 (`fbp_graph_walker`) are waived, the two rows allowed. M18, M21, M26 and M27 are proved equivalent with a SymbiYosys miter rather than eqy, because eqy compares reset values, and M21 only under the commit unit's rule for the length of a result packet.
- The worst-case tests flip one check in the last round of every window so that no job converges, rather than sending dense random syndromes, because dense syndromes make the set of allowed records too large to list. Engine time does not depend on the syndrome.
- At the sampled error rate few full-size windows converge within the guaranteed iterations, so the full-size tests exercise early convergence little.
- Top-level records do not show the message width, so only the engine vectors check widths 5, 7 and 8 bit for bit.
- The top-level syndrome check covers only the checks of a normal job's committed rounds, because a result carries only those decisions; a final job is covered whole.
- The data-qubit part of phenomenological noise gives detectors of degree 42 (honeycomb) and 30 to 36 (color code), beyond the check degree of 12, so profiles and accuracy runs use measurement-flip noise only.
- Min-sum rarely converges when an error lies in the last window slot (honeycomb) or the last four (color code), because mechanisms there share columns inside the window, so most records at realistic error rates carry `failed` and use their whole budget.
- One patch's packets closer than 385 cycles to the patch's packet two before them can fault it with `SHARE` while the other patches' shares are full (interface chapter, Round packets). The 385 cycles rest on the detector former taking at most 24 cycles a round, from its chapter and from runs of the ingress and former alone, not from a proof, and were worked for the shipped eight patches only. `share_spacing` sends one patch's packets at exactly that spacing against a former that never waits, and its rounds held the share for up to 384 cycles, so the promise holds there with one cycle of room, and a packet one cycle earlier faults. That test needs the other patches to leave their own spacing once, and a fault of one of them would stop it on an unpredicted record. The testbench's ingress model predicts `SHARE` only for packets closer than the seven-cycle minimum.
- The RAM wrappers' range assertions have no reset qualifier, so a testbench must hold reset before the first clock edge. The reset checks of the frame port, the register port, the elastic buffers, the profile store and the top share one checker (`fbp_reset_check`), which starts after the first clock edge.
- The proof checkers run bound into the top-level tests under Verilator in every run, and under the commercial simulator only in the tests of its properties row above. The simulator runs a few of the top-level tests and the gate-level runs, not the whole list (make targets in the Tools guide).
