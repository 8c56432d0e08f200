rtl/gft_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/feed/gft_feed_out_pkg.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/gft_fifo.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/checkers/gft_fifo_checker.sv
rtl/feed/gft_feed_out_source.sv
rtl/feed/gft_feed_out_fifo.sv
rtl/feed/gft_feed_out_split.sv
rtl/feed/gft_feed_out_stream.sv
rtl/feed/gft_feed_out.sv
rtl/feed/checkers/gft_feed_out_checker.sv
dv/feed/unit/out/gft_feed_out_harness.sv
