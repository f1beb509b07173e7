`verilator_config

// the monitor and model processes update shared testbench state at once, in the order the clock edge runs them
lint_off -rule BLKSEQ -file "*dv/unit/engine/*"

// model helpers take plain int arguments and use only their low bits, and the job class is filled field by field
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/engine/*"

// the job class sits in the testbench beside the model that uses it
lint_off -rule DECLFILENAME -file "*dv/unit/engine/*"
