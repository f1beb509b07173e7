`verilator_config

// model helpers take plain int indices and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/fair_sched/*"

