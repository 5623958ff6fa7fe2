// Lint waivers, one reason each
`verilator_config

// The assertion macros disable their checks with the asynchronous reset, which the
// lint tool reads as a synchronous use of the same net.
lint_off -rule SYNCASYNCNET

// The package holds the constants of every unit, and each shipped build uses
// only its own share of them.
lint_off -rule UNUSEDPARAM -file "*/dif_pkg.sv"

// Only F1 reads keep_next in a flush. The flush compares of F2 and of the
// delivery side ignore it, because the block it spares is never there yet.
lint_off -rule UNUSEDSIGNAL -file "*/dif_pkg.sv" -match "*'flush'*"
lint_off -rule UNUSEDSIGNAL -file "*/dif_fetch_control.sv" -match "*'flush'*"
lint_off -rule UNUSEDSIGNAL -file "*/dif_ibuf.sv" -match "*'flush_i'*"
