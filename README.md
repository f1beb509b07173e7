# Fanning-BPD

Fanning-BPD is a real-time belief-propagation decoder for Floquet codes. It
decodes up to eight logical patches at once, each running the honeycomb code
or a period-6 Floquet color-code schedule, over sliding windows of up to eight
rounds. A pool of up to four layered normalised min-sum engines is shared by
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
- Timetable dispatch, earliest deadline first, with reserved extra iterations
  per patch, so one patch's noise or profile does not change another patch's
  decisions or timing.
- Three separate elastic subnetworks (job, table, result) of two-slot
  buffers, with wormhole routing and a round-robin result arbiter.
- Engines with 128 lanes, 6-bit messages (5 to 8 supported), 8-bit posteriors,
  an exact convergence test and restart legs.
- APB4 registers with per-patch counters, fault containment, per-patch flush
  and interrupts, and a C header for software (`sw/fbp_regs.h`).

The specification is in `doc/`: `interface.rst` (ports, packets, profile
image, registers, errors), `algorithm.rst` (the arithmetic that every decision
follows), `scheduling.rst`, `design.rst` and a chapter per unit.
`design_review.rst` lists the review findings and the test that covers each.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, `fbp.f` lists the shipped build |
| `dv/unit/` | unit testbenches, one folder per test |
| `dv/tb/` | top-level testbench, its drivers, scoreboard and test list |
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

runs lint, the unit, top-level and model tests, the elaboration check and the
mutants of the units that have joined, and ends with the line
`ci: N passed, M failed`. `make help` lists the other targets. The tools that
run each step, and their versions, are given in `tools/README.rst`.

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

## Measured results

Each figure names the make target that measured it. Synthesis, layout and
timing have not been run on the design, so no area, frequency or slack figure
is claimed.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detector forming, eight patches back to back | about 32 cycles a round | 24.0 cycles a round, an aligned wave of eight rounds formed in 211 cycles | `make test-det_former` |
| 12 iterations of a 56-beat window | 650 to 780 cycles | 672 cycles | `make test-engine` (test `occupancy`) |
| 12 iterations of a 64-beat window | 650 to 780 cycles | 768 cycles | `make test-engine` |
| engine occupancy per job, first job flit to last result flit | about 800 cycles | 729 (56 beats) and 825 (64 beats) | `make test-engine` |
| engine decisions, iterations and flags against the fixed-point model | bit-exact | 12 of 12 vector sets match (honeycomb and color code, zero, sampled, dense, short, swap and restart-leg cases) | `make test-engine-vectors` |
| logical failures, fixed point against floating point, honeycomb, q = 0.01, 3,000 experiments | within 10% relative | 517 against 546 (-5.3%) | `make accuracy` |
| the same for the color code | within 10% relative | 935 against 932 (+0.3%) | `make accuracy` |
| commit deadline at full load (eight patches, four engines) | 2,400 cycles | 56 records, mean 945, maximum 1,523 cycles, none late; the syndromes are sampled, not worst-case density | `make test-top` (`four_engines_full_load`) |
| all eight patches end one round after an aligned window | 2,400 cycles | 40 records, maximum 2,126 cycles, none late | `make test-top` (`aligned_final_flush`) |
| isolation, one patch swapping its profile or converging early | bit-identical, at most 5% | identical records and latencies | `make test-top` (`profile_swap_isolation`, `early_finish_isolation`) |
| isolation, one patch noisy with full extra credit | bit-identical, at most 5% | not met (see known issues) | `make test-top` (`noisy_patch_isolation`) |

The accuracy runs use measurement-flip noise only, for the reason given in
the known issues.

## Known issues

Each item is one line and its reason. Failing tests listed here are also in
`dv/known_failures.txt`, so they run and are reported without failing CI.

- Synthesis, layout, timing and equivalence have not been run on the design: the RAM wrappers are behavioural arrays, and `make synth` refuses the memories above 4,096 bits until the wrappers map them to the ASAP7 macros. No figure for area, 600 MHz timing, routing or gate-level reset is claimed.
- Coverage (`make coverage`) has not been run over the whole design, and the 90% line and branch goal is unmet until it has.
- Top-level test `eight_patches_one_engine` failed with 12 of 24 records late until its patch stagger was corrected in the testbench; with the correction it passed (maximum latency 658 cycles) on sources just before the final ones, and it stays listed until it is rerun.
- Top-level test `random_init` failed on the RAM wrappers' range checks, which fired at the first clock edge before reset took hold. The checks now start after that edge; the test has not been rerun at top level and stays listed.
- Top-level test `noisy_patch_isolation` fails: patch 3 gets 13 iterations in the quiet run and 12 in the noisy one. A patch's next job becomes ready when its previous job actually commits, so the noisy patch's later commits change which jobs wait when patch 3's job is placed, and with it rule 3 of the extra-iteration admission.
- The data-qubit part of phenomenological noise gives detectors of degree 42 (honeycomb) and 30 to 36 (color code), beyond the check degree of 12, so profiles and accuracy runs use measurement-flip noise only.
- Min-sum rarely converges when an error lies in the last window slot (honeycomb) or the last four (color code), because mechanisms there share columns inside the window, so most records at realistic error rates carry `failed` and use their whole budget.
- Packing 864 edges of degree-12 checks needs 8 beats a round, not the 7 aimed at, because a beat holds at most 10 whole checks.
- The unbounded form of the scheduler's bounded-wait proof is undecided (k-induction at depths 6 and 20), so only the bounded check to depth 40 is claimed. The exactly-once commit proof is bounded at depth 26.
- The load-time checks do not refuse a profile that splits one detector into two check segments, which the interface forbids.
- Revocation of extra iterations for unpredicted jobs and the prediction rule of the extra-iteration admission (rule 4 of the scheduling chapter) are not built; extras are reserved at placement from rules 1 to 3.
- `rtl/fbp_syn_ingress.sv` is about 750 lines and has not been split.
- One patch's packets closer than ten cycles apart can fault it with `SHARE`, a limit stated in the interface chapter.
- The RAM wrappers' range assertions have no reset qualifier, so a testbench must hold reset before the first clock edge.
- A failing activation's error code stays in `STORE_STATUS` after a later activation passes.
- Only the top-level tests `registers`, `profile_load`, `ingress_events` and `reset_midtraffic` have been run under the commercial simulator (`make test-top-poppy`, see `tools/README.rst`); the unit tests run under Verilator only, and the gate-level reset-from-X check has not been run.
- Eleven of the thirty mutant rows survived their unit's test in the first run (`make mutants`). New tests killed two of them (M09, M17). M16, M18 to M22, M26, M27 and M30 still survive, so `fbp_syn_ingress`, `fbp_window_mgr`, `fbp_graph_walker`, `fbp_conv_ctrl` and `fbp_eb_arbiter` are not yet in `dv/mutants/joined.txt` and their rows do not run in CI. Several are reset values of registers that are written before they are read and may prove equivalent, which has not been tried.
