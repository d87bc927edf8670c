`verilator_config

// the synchronizer output is the asynchronous reset of the rest of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/prim/mcs_rst_sync.sv"

// bytes 52 to 63 of a directory entry are reserved and read by nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/mcs_pkg.sv" -match "*'bytes'*"

// the sign bit does not decide whether a pattern is a NaN
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/mcs_pkg.sv" -match "*'bits'*"

// the occupancy bound is constant for depths of the form 2^n - 1 and still documents the invariant
lint_off -rule CMPCONST -file "*rtl/prim/mcs_fifo.sv" -match "*limited range*"
