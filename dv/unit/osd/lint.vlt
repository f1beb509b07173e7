`verilator_config

// the bank, walker and monitor processes update testbench state in the order the clock edge runs them
lint_off -rule BLKSEQ -file "*dv/unit/osd/*"

// model helpers take plain int arguments and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/osd/*"
