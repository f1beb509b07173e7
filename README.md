# Fanning-BPD

## Running the tests

```
make ci
```

runs lint, the unit and model tests, the elaboration check and the mutants of
the units that have joined, and ends with the line `ci: N passed, M failed`.
`make help` lists the other targets. The tools that run each step, and their
versions, are given in `tools/README.rst`.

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
