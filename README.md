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
  jobs. An unpredicted job revokes reserved extras, and a faulted or flushed
  patch's extras are revoked within 10 cycles. No decision depends on how
  another patch's jobs converge.
- One iteration budget per job held in an engine: an engine holds at most one
  stored job beside the one decoding, keeps each job's budget with the tag of
  its start, and applies a revocation only to the job it names.
- Three separate elastic subnetworks (job, table, result) of two-slot
  buffers, with wormhole routing and a round-robin result arbiter.
- Engines with 128 lanes, 6-bit messages (5 to 8 supported), 8-bit posteriors,
  an exact convergence test and restart legs, with memories sized from the
  build's largest window.
- APB4 registers with per-patch counters, fault containment, per-patch flush
  and interrupts, and a C header for software (`sw/fbp_regs.h`).
- RAM wrappers that keep arrays of up to 4,096 bits in flops and tile larger
  ones from the ASAP7 `fakeram` and `fakeregfile` macros.

The specification is in `doc/`: `interface.rst` (ports, packets, profile
image, registers, errors), `algorithm.rst` (the arithmetic that every decision
follows), `scheduling.rst`, `design.rst` (units and memories), `formal.rst`,
`verification.rst` (the correctness invariants and their checks) and a chapter
per unit. `design_review.rst` lists the review findings and the
test that covers each.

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
| `tools/` | everything that names the commercial tools, see `tools/README.rst` |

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
only. `make coverage` merges the counted runs. `make help` lists the other
targets. The tools that run each step, and their versions, are given in
`tools/README.rst`.

Each folder `dv/unit/<name>/` is one test, run alone by `make test-<name>`.
Its `sources.f` lists the RTL files and then the testbench files, by their
paths from the repository root, and the testbench top is `tb_<name>`. The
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
compiled once and its tests run in parallel; `dv/tb/README.rst` describes the
builds, `TOPTB_CONFIG` and `TOPTB_ONLY`.

## Measured results

Each figure names the make target that measured it. Top-level figures are from
seed 1. Unless a row names another tree, every figure was measured on the
release tree (the RTL of this commit). Trees are named by their commit, and
the block is laid out unit by unit.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detector forming, eight patches back to back | about 32 cycles a round | 24.0 cycles a round, an aligned wave of eight rounds formed in 211 cycles | `make test-det_former` |
| 12 iterations of a 56-beat window | 650 to 780 cycles | 672 cycles | `make test-engine` (test `occupancy`) |
| 12 iterations of a 64-beat window | 650 to 780 cycles | 768 cycles | `make test-engine` |
| engine occupancy per job, first job flit to last result flit | about 800 cycles | 734 to 740 (56 beats) and 823 to 836 (64 beats), over seeds 1 to 3 | `make test-engine` |
| engine decisions, iterations and flags against the fixed-point model, message widths 5 to 8 | bit-exact | 48 of 48 vector sets match, 12 at each width 5 to 8 (honeycomb and color code, zero, sampled, dense, short, swap and restart-leg cases) | `make test-engine-vectors` |
| converged results reproduce their window's folded syndrome, recomputed from the profile | every converged result | checked on every converged result of the engine tests and of every top-level run, none failing | `make test-engine`, `make test-top` |
| logical failures, fixed point against floating point, honeycomb, q = 0.01, 3,000 experiments | within 10% relative | 517 against 546 (-5.3%) | `make accuracy` |
| the same for the color code | within 10% relative | 935 against 932 (+0.3%) | `make accuracy` |
| commit deadline at full load, sampled syndromes (eight patches, four engines, 9x12 profile) | 2,400 cycles | 56 records, mean 1,178, maximum 1,756 cycles, none late | `make test-top` (`four_engines_full_load`) |
| commit deadline at worst-case density, eight patches never converging at the largest weight, aligned, 9x12 profile | 2,400 cycles | 56 records (8 with extras, which the admission refuses while other jobs wait), maximum 2,073 cycles, none late | `make test-top` (`worst_case_aligned`) |
| the same on the full-size 12x18 profile (8 beats a round, every job takes its whole charge) | 2,400 cycles | maximum 2,361 cycles, none late, but `commit_by_job_end_a` stops the run (known issue); the figure is from a run with the assertion's stop lifted, outside make | `make test-top` (`full_worst_case_aligned`) |
| the same, windows 300 cycles apart, full-size profile | 2,400 cycles | 56 records, 45 with extras, maximum 2,290 cycles, none late | `make test-top` (`full_worst_case_staggered`) |
| the same on the one-engine build, 3,000-cycle rounds, windows 1,500 cycles apart | 2,400 cycles | 56 records, all with extras, maximum 1,778 cycles, none late | `make test-top` (`e1_worst_case_one_engine`) |
| all eight patches end one round after an aligned window, 9x12 profile | 2,400 cycles | 40 records, mean 1,334, maximum 2,359 cycles, none late | `make test-top` (`aligned_final_flush`) |
| the same on the full-size profile | 2,400 cycles | not met: 4 late records, maximum 2,563 cycles (from a run with the stop of `commit_by_job_end_a` lifted, outside make; known issue) | `make test-top` (`full_aligned_final_flush`) |
| final jobs of patches that end at different rounds | 2,400 cycles | 21 records, mean 1,031, maximum 2,575 cycles, one late (patch 0 sends a W 2, C 1 round every 150 cycles, above the load the deadline is promised for) | `make test-top` (`final_flush`) |
| final jobs revoking the reserved extras of every engine, 9x12 and full-size profiles | no late record, revoked records bit-exact | 9x12: 16 records, maximum 2,136 cycles, none late; full size: not met, 2 late records (2,424 and 2,476 cycles, from a run with the assertion's stop lifted, outside make; known issue) | `make test-top` (`revocation_final_jobs`, `full_revocation_final_jobs`) |
| honeycomb and color-code (12x24) patches side by side at full load, full-size profiles | 2,400 cycles | maximum 2,070 cycles, none late, but `commit_by_job_end_a` stops the run (known issue; figure from a run with the stop lifted, outside make) | `make test-top` (`full_color_mix`) |
| isolation, one patch never converging at the largest weight | bit-identical, at most 5% | 9x12: identical records, 35 of 35 latencies of the other patches equal (largest ratio 1.000), the noisy patch ran extras on 5 of 5 records; full size: records identical and latency ratio 1.000 with the stop of `commit_by_job_end_a` lifted (known issue) | `make test-top` (`noisy_patch_isolation`, `full_noisy_patch_isolation`) |
| isolation, one patch swapping its profile or converging early | bit-identical, at most 5% | identical records, largest latency ratio 1.000 (swap) and 1.021 (early finish) | `make test-top` (`profile_swap_isolation`, `early_finish_isolation`) |
| records at the counts charged while the frame port is held for stretches longer than a job | bit-exact, no hang | 3 of 3 seeds pass, every record matching the model at the count it reports | `make test-top` (`held_results`) |
| a faulted or flushed patch's extras revoked and its prediction dropped, one engine | the other patch's records as in the interface chapter | both pass (`STALE` 1, the other patch's first record within the bound and at the extras of rules 1 to 3) | `make test-top` (`e1_fault_revocation`, `e1_flush_revocation`) |
| bounded wait, 2 patches, 2 engines, reduced charges | bounded | every waiting request granted within 24 cycles, to depth 32 | `make formal` (`sched_wait`) |
| rounds committed exactly once and in order, window manager and commit unit | every round of every patch | proved unbounded by k-induction with lemmas (`commit_once_prove`, `window_once_prove`); `commit_once` also bounded to depth 30; covers reach the third transfer in the window manager alone | `make formal` |
| proofs on two cores | about 10 minutes | 13 of 13 proofs pass; 334 s at `JOBS=2` while other builds ran, and 23 min 23 s as the low-priority step beside the test step in the CI run below | `make formal` |
| line and branch coverage of `rtl/`, unit runs and the default and one-engine top-level runs merged | 90% | lines 96.0% (1,720 of 1,792), branches 97.3% (990 of 1,017), three bins and one branch excluded with their reasons in `dv/coverage_exclusions.txt` | `make coverage` |
| cover points of the test plan | every bin | 63 of 63 bins reached | `make coverage` |
| mutant rows | 30 rows, every row killed, at most two waived | 30 rows; of the 28 rows of the joined units, 21 killed, M18, M21, M22, M26 and M27 proved equivalent, M19 and M20 waived; M31 survives and M32 has no test, so their units are not joined (see the known issues) | `make mutants` |
| every build through the synthesis lint (no latch, loop, undriven or multiply driven net) | 5 of 5 builds | 5 of 5 pass, three per-site waivers, each citing its range assertion | `make elab` |
| netlist from unknown state through reset | every control output known | pass on the full-size netlist of the release tree, and of tree 3367f7e | `make gate-reset` |
| one top-level test on the synthesized netlist | pass | `one_patch` passes on the full-size netlist of the release tree, and of tree 3367f7e | `make gate-top GATE_TEST=one_patch` |
| CI on an eight-core machine | 30 minutes | 26 min 37 s at `JOBS=8` on a clean clone with an empty `HOME` (test 26 min 35 s, with lint 15 min 51 s, elab 1 min 54 s, formal 23 min 23 s and mutants 8 min 56 s beside it), 141 runs passed and the 5 known failures reported; unit layouts at low priority ran beside it | `make ci` |

Synthesis at the ASAP7 slow corner against `syn/fbp_top.sdc` (1,667 ps).
"Estimate" is the synthesis tool's own figure, which allows for the buffering
that layout adds, and "as written" times the netlist before any buffering.
The large negative "as written" figures are unbuffered nets that drive many
macro pins or the reset net. A unit alone has its ports at the SDC's 400 ps
input delay, so its border paths are stricter than in the top.

| unit | tree | cells | area (um2) | flops | macros | estimate (ps) | make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `fbp_top`, full size, four engines | release | 3,392,966 | 692,995 | 553,589 | 785 | -136 (worst paths -40.3 from `u_conv.init_busy_q` to the walker's `prior_read_i`, -22.6 from `load_q` to `load_i`; as written -7,699, one address register in the store's check to 40 macro address pins) | `make synth SYNTH_TOP=fbp_top` |
| the same, earlier | 3367f7e | 3,387,441 | 691,149 | 553,666 | 785 | -117 | `make synth SYNTH_TOP=fbp_top` |
| the same, earlier | 780cfcb | 3,391,795 | 690,426 | 547,870 | 785 | -65 | `make synth SYNTH_TOP=fbp_top` |
| each engine inside it | release | 774,426 | 146,353 | 124,653 | 140 | | the same |
| one patch, one engine, W 2, 5-bit messages | release | 873,166 | 220,277 | 148,551 | 352 | +1 | `make synth SYNTH_TOP=fbp_top_p1_e1_w2_m5` |
| the same before the engine's memories followed the window | 19d786d | 955,621 | 233,521 | 163,461 | 348 | +3 | the same |
| `fbp_engine`, alone and flattened | release | 828,729 | | | | +3 | `make synth-unit SYNTH_TOP=fbp_engine` |
| `fbp_graph_walker` | 627797e | | | | | +8 | `make synth-unit SYNTH_TOP=fbp_graph_walker` |
| `fbp_det_former` | release | 82,274 | 33,404 | 7,692 | 65 | +13 | `make synth SYNTH_TOP=fbp_det_former` |
| `fbp_window_mgr` | release | 33,047 | 7,064 | 8,287 | 9 | 0 | `make synth SYNTH_TOP=fbp_window_mgr` |
| `fbp_csr` | release | 13,764 | 2,039 | 2,524 | 0 | +1 | `make synth SYNTH_TOP=fbp_csr` |
| `fbp_fair_sched` | release | 12,507 | 1,876 | 1,682 | 0 | +27 | `make synth SYNTH_TOP=fbp_fair_sched` |
| `fbp_conv_ctrl` | release | 11,644 | 1,746 | 3,738 | 0 | +38 | `make synth SYNTH_TOP=fbp_conv_ctrl` |
| `fbp_syn_ingress` | release | 5,926 | 1,145 | 1,386 | 1 | +7 | `make synth SYNTH_TOP=fbp_syn_ingress` |
| `fbp_sched_store` | release | 15,648 | 43,393 | 2,417 | 150 | +3 | `make synth SYNTH_TOP=fbp_sched_store` |
| `fbp_commit` | release | 61,710 | 9,251 | 17,080 | 0 | +25 | `make synth SYNTH_TOP=fbp_commit` |
| `fbp_eb_table_net` | release | 16,121 | 2,460 | 5,076 | 0 | +51 | `make synth SYNTH_TOP=fbp_eb_table_net` |
| `fbp_eb_job_net` | release | 13,574 | 2,059 | 4,244 | 0 | +83 | `make synth SYNTH_TOP=fbp_eb_job_net` |
| `fbp_eb_result_net` | release | 12,873 | 2,160 | 4,447 | 0 | +59 | `make synth SYNTH_TOP=fbp_eb_result_net` |
| `fbp_bp_bank` | release | 1,417 | 205 | 251 | 0 | +103 | `make synth SYNTH_TOP=fbp_bp_bank` |

The full-size run needs about 12 to 14 GB and took 10 to 16 minutes on six
threads (`make synth SYNTH_TOP=fbp_top SYNTH_THREADS=6`). Tree 3367f7e is the
release tree before the register unit's starting-phase check, the range guards
of the one- and three-patch builds and the engine's border registers, and
780cfcb is the tree before the scheduler's stage-7 change and the engine's
registered priors.

The block is far past 40,000 cells, so it is laid out unit by unit from
`pnr/config.mk` and `syn/fbp_top.sdc`, and the engine by its own units, with
the core and walker at 32 lanes and a 2-round window (`dv/lint/fbp_bp_engine_small.sv`,
`dv/lint/fbp_graph_walker_small.sv`), because their full size is far past
what one layout run takes here. Cells include the buffers that layout adds
and no fill, and area is that of the cells and macros.

| unit | tree | cells | area (um2) | router DRC | routed nets | WC setup | WC hold | BC setup | BC hold | routed netlist against RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `fbp_syn_ingress` | release | 9,050 and 1 macro | 1,388.4 | 0 | 8,772 of 8,772 | +123.1 ps | +36.2 ps | +646.7 ps | +4.0 ps | equal |
| `fbp_fair_sched` | release | 15,861 | 2,113.8 | 0 | 17,004 of 17,004 | +172.3 ps | +32.0 ps | +522.7 ps | +9.2 ps | equal |
| `fbp_csr` | release | 17,387 | 2,299.0 | 0 | 17,129 of 17,129 | +206.1 ps | +25.8 ps | +523.5 ps | +9.5 ps | equal |
| `fbp_window_mgr` | release | 53,749 and 9 macros | 8,774.1 | 0 | 52,203 of 52,203 | +357.8 ps | +28.6 ps | +758.3 ps | +7.2 ps | equal |
| `fbp_conv_ctrl` | release | 21,129 | 2,530.1 | 0 | 20,822 of 20,822 | +364.0 ps | +24.1 ps | +671.8 ps | +9.3 ps | equal |
| `fbp_bp_check_tree` | 627797e | 87,344 | 10,700.2 | 0 | 85,866 of 85,866 | +269.0 ps | +42.8 ps | +719.7 ps | +7.7 ps | equal |
| `fbp_bp_engine`, 32 lanes, W 2 | 627797e | 207,649 | 25,888.6 | 0 | 215,972 of 215,972 | +135.7 ps | +49.0 ps | +486.6 ps | +5.1 ps | equal |
| `fbp_graph_walker`, 32 lanes, W 2 | 627797e | 280,573 and 32 macros | 40,746.5 | 0 | 275,119 of 275,119 | +240.6 ps | +16.0 ps | +559.6 ps | +3.3 ps | equal |
| `fbp_det_former` | release | 126,430 and 65 macros | 37,871.1 | 0 | 124,550 of 124,550 | +99.9 ps | +58.9 ps | +506.0 ps | +7.7 ps | equal |
| `fbp_sched_store` | release | 62,211 and 150 macros | 46,784.3 | 0 | 51,519 of 51,519 | +189.5 ps | +31.8 ps | +716.0 ps | +6.7 ps | equal |
| `fbp_commit` | release | 95,662 | 12,064.3 | 0 | 93,309 of 93,309 | +161.8 ps | +20.6 ps | +502.9 ps | +8.1 ps | equal |
| `fbp_eb_job_net` | release | 20,995 | 2,645.1 | 0 | 20,336 of 20,336 | +420.3 ps | +22.4 ps | +619.1 ps | +8.8 ps | equal |
| `fbp_eb_result_net` | release | 23,103 | 2,960.8 | 0 | 22,811 of 22,811 | +605.6 ps | +26.2 ps | +877.1 ps | +7.2 ps | equal |
| `fbp_eb_table_net` | release | 24,247 | 3,106.6 | 0 | 23,321 of 23,321 | +808.6 ps | +18.8 ps | +970.7 ps | +8.6 ps | equal |
| `fbp_bp_bank` | release | 2,077 | 247.8 | 0 | 2,239 of 2,239 | +254.7 ps | +53.3 ps | +753.9 ps | +9.0 ps | equal |

Each row is measured by `make pnr SYNTH_TOP=<unit>`, which ends with
`make pnr-check`, and by `make equiv SYNTH_TOP=<unit>`. Tree 627797e is the
engine before its border registers and the convergence control's window
sizing.

The accuracy runs use measurement-flip noise only, for the reason given in
the known issues.

## Known issues

Each item is one line and its reason. Failing tests listed here are also in
`dv/known_failures.txt`, so they run and are reported without failing CI.

- The full-size `fbp_top` misses 1,667 ps in the synthesis estimate by 136 ps on the release tree (117 ps on 3367f7e, 65 ps on 780cfcb), after two attempts this release. Its worst paths cross from the convergence control's registers into the walker's ports (`init_busy_q` to `prior_read_i` -40.3 ps, `load_q` to `load_i` -22.6 ps, `tags_q` -16.9 ps), a border that the synthesis estimate budgets apart while the engine timed alone and flattened meets with +3 ps (`make synth SYNTH_TOP=fbp_top`, `make synth-unit SYNTH_TOP=fbp_engine`).
- `full_aligned_final_flush` gives four late records on the full-size profile (up to 2,563 cycles on the release tree, and 2,534 with the streaming commit unit described below): two regular and two final jobs an engine need about 2,850 cycles from the aligned wave under the charges, past the final jobs' deadline.
- `full_revocation_final_jobs` gives two late records on the full-size profile (2,424 and 2,476 cycles on the release tree, 2,416 and 2,468 with the streaming commit unit): the four revocations go out one at a time with the settling time between them, about 62 cycles apart, while the four deadlines lie within 30 cycles.
- On the full-size profile, when jobs on several engines end together, the commit unit takes one result at a time and the records of a wave leave 30 to 49 cycles apart, so `commit_by_job_end_a` stops `full_worst_case_aligned`, `full_noisy_patch_isolation`, `full_color_mix` and the two tests above (no record is late in the first three). A commit unit that takes results at the flit rate was built and passes its unit test, `commit_order` and those three tests, but did not land, because the exactly-once proofs' lemmas read the old unit's states and `commit_order` took an hour on it.
- The 35-cycle load allowance does not cover the fourth packet of an aligned wave behind the single packet sender (its first flit 74 cycles after its grant), found by review (V4 of the review table); the full-size tests above are where it would show.
- After a long frame-port hold, the one packet sender can stall behind an engine that is still decoding its stored job, and stage 1 still counts an engine that is stored past its reservation as ending soon (V2 and V3). Deadlines and isolation are promised only while the frame port takes every record when offered, and the top-level job-end assertion allows 4,800 cycles after a hold.
- Top-level test `final_flush` gives one late record (2,575 cycles): patch 0 sends a W 2, C 1 round every 150 cycles, but its jobs can follow one another only every 354 cycles. The interface chapter promises the deadline only at one round per microsecond, and the test checks the late flag rather than the deadline.
- Jobs are held to their timetable entry (stamp plus 272 cycles), so `aligned_final_flush` peaks at 2,359 cycles on the 9x12 profile, 41 under the deadline.
- A request that rises after its deadline has passed goes behind jobs that were already overdue, as the scheduling chapter states.
- Paths inside the engine that still cross two module borders in one cycle (the iteration end into the squash, snapshot and walker stop, the unload decision row, `gamma`) were left as they are, because registering them would move decisions or the unload by a cycle.
- The reduced engine builds laid out (32 lanes) cannot decode the shipped profiles, and their BC hold is thin (+5.1 ps core, +3.3 ps walker).
- The ports are timed against a virtual clock with a fixed 110 ps latency, while the trees of units laid out alone run from about 114 to 503 ps, so deep-tree units carry extra hold buffers on their port paths.
- The layout reads copies of the `fakeregfile` abstracts with their M4 power stripes pulled back 0.2 um from the pin edge (`pnr/trim_macro_power.py`), because the originals gave 314 router DRC violations at the pins.
- The macros have one timing view, which serves both the WC and the BC corner.
- The walker's prior tables take 46,080 flop bits an engine and its beat tables 512 register files, because the RAM wrappers have no write mask.
- Mutant row M31 (`fbp_ram_1r1w`) survives and is equivalent by reading but not by a proof, and M32 (`fbp_top`) has no unit test, so those two units stay out of the mutant step (`dv/mutants/README.rst`).
- M19 and M20 (`fbp_graph_walker`) are waived, the two rows allowed, with their reasons in `dv/mutants/README.rst`. M18, M21, M26 and M27 are proved equivalent with a SymbiYosys miter rather than eqy, because eqy compares reset values, and M21 only under the commit unit's rule for the length of a result packet.
- The unbounded forms of `sched_safety` and `sched_wait` are undecided (`make formal-extra`), so they are claimed to depths 30 and 32. `sched_wait` ties the arrival prediction, flush and halt to zero, and the formal chapter argues from the scheduling chapter, without a proof, that neither lengthens a wait.
- With the commit unit in place, the exactly-once covers do not reach a third job by step 48; the third transfer is reached only in the window manager's own proof.
- The worst-case tests flip one check in the last round of every window so that no job converges, rather than sending dense random syndromes, because dense syndromes make the set of allowed records too large to list. Engine time does not depend on the syndrome.
- At the sampled error rate few full-size windows converge within the guaranteed iterations, so the full-size tests exercise early convergence little.
- Top-level records do not show the message width, so only the engine vectors check widths 5, 7 and 8 bit for bit.
- The top-level syndrome check covers only the checks of a normal job's committed rounds, because a result carries only those decisions; a final job is covered whole.
- The data-qubit part of phenomenological noise gives detectors of degree 42 (honeycomb) and 30 to 36 (color code), beyond the check degree of 12, so profiles and accuracy runs use measurement-flip noise only.
- Min-sum rarely converges when an error lies in the last window slot (honeycomb) or the last four (color code), because mechanisms there share columns inside the window, so most records at realistic error rates carry `failed` and use their whole budget.
- Packing 864 edges of degree-12 checks needs 8 beats a round, not the 7 aimed at, because a beat holds at most 10 whole checks.
- The load-time checks do not compare a phase's check, detector and mechanism counts with 288, 96 and 288, nor its edges with 864, so an image that breaks them is refused by no check; the interface chapter requires images to keep to them, and `term_check_in_round_a` fires in simulation on such an image.
- `ITER.maximum` takes values up to 63, while extras are capped at 32 a job by the scheduler.
- After the flush of an enabled patch, `P_STATUS` reads `DISABLED` for one cycle before `ARMED`; a start packet is accepted in that cycle.
- One patch's packets closer than ten cycles apart can fault it with `SHARE`, a limit stated in the interface chapter.
- The RAM wrappers' range assertions have no reset qualifier, so a testbench must hold reset before the first clock edge. The reset checks of the frame port, the register port, the elastic buffers, the profile store and the top share one checker (`fbp_reset_check`), which starts after the first clock edge.
- The proof checkers run bound into the top-level tests under Verilator, and under the commercial simulator only in `one_patch` and `final_flush` (its make target is given in `tools/README.rst`).
