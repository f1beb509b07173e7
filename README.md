# Fanning-BPD

## Running the tests

```
make ci
```

runs lint, the unit and model tests, the elaboration check and the mutants of
the units that have joined. `make help` lists the other targets. The tools
that run each step, and their versions, are given in `tools/README.rst`.
