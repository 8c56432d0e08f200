rtl/gft_pkg.sv
rtl/common/gft_crc32_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/gft_fifo.sv
rtl/feed/gft_feed_parse_sum.sv
rtl/feed/gft_feed_parse_delay.sv
rtl/feed/gft_feed_parse.sv
rtl/checkers/gft_fifo_checker.sv
rtl/feed/checkers/gft_feed_parse_checker.sv
dv/feed/unit/parse/gft_feed_parse_harness.sv
