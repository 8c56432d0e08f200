rtl/gft_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/feed/gft_feed_decide_pkg.sv
rtl/feed/gft_feed_decide_queue.sv
rtl/feed/gft_feed_decide_timers.sv
rtl/feed/gft_feed_decide_pipe.sv
rtl/feed/gft_feed_decide_events.sv
rtl/feed/gft_feed_decide.sv
rtl/feed/checkers/gft_feed_decide_checker.sv
dv/feed/unit/decide/gft_feed_decide_harness.sv
