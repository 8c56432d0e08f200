`verilator_config

// The checkers sample rst_n in their disable iff clauses, and the register
// checker also in the property that the port is closed in reset, which the
// linter counts as a synchronous use of the asynchronous reset. The synthesis
// list, linted without the checkers, still reports a real mix.
lint_off -rule SYNCASYNCNET -file "*" -match "*rtl/feed/checkers/*"
lint_off -rule SYNCASYNCNET -file "*" -match "*rtl/checkers/*"

// Packages carry the limits of the specification for every unit and test,
// and a constant that no unit reads yet is not a fault.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The decision unit reads a few fields of the shared structs: the settings
// only for the gap and request fields, and each event, feed entry and chain
// only for the fields of its own rule.
lint_off -rule UNUSEDSIGNAL -file "*rtl/feed/gft_feed_decide.sv" -match "*'done_event'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/feed/gft_feed_decide_pipe.sv" -match "*'regs_decide_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/feed/gft_feed_decide_pipe.sv" -match "*'event_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/feed/gft_feed_decide_pipe.sv" -match "*'state'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/feed/gft_feed_decide_pipe.sv" -match "*'chain'*"
