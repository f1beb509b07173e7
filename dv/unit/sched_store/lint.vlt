`verilator_config

// testbench processes update the shared model queues at once, in the order the clock edge runs them
lint_off -rule BLKSEQ -file "*dv/unit/sched_store/*"

// model helpers take plain int arguments and use only the low bits of them
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sched_store/*"

// the burst class sits in the package beside the model that uses it
lint_off -rule DECLFILENAME -file "*dv/unit/sched_store/*"
