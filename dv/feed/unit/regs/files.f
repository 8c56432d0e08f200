rtl/gft_pkg.sv
rtl/common/gft_crc32_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/feed/gft_feed_regs_axil.sv
rtl/feed/gft_feed_regs_counters.sv
rtl/feed/gft_feed_regs_file.sv
rtl/feed/gft_feed_regs.sv
rtl/feed/checkers/gft_feed_regs_checker.sv
dv/feed/unit/regs/gft_feed_regs_harness.sv
