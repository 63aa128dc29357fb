`verilator_config

// RESET IN DISABLE IFF
// Checkers sample rst_n in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. Only the checker build reads it.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'"

// CHECKER PORTS
// A checker declares the ports of its unit that its properties may need, and
// not every port is read in every configuration.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*_chk.sv"
