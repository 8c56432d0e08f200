`verilator_config

// The register checker reads rst_n both in disable iff and in the property
// that the port is closed in reset, and Verilator takes either as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*rtl/feed/checkers/gft_feed_regs_checker.sv*"
