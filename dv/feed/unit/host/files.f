rtl/gft_pkg.sv
rtl/common/gft_crc32_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/common/gft_fifo.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/checkers/gft_fifo_checker.sv
rtl/feed/gft_feed_host_rx.sv
rtl/feed/gft_feed_host_tx.sv
rtl/feed/gft_feed_host.sv
rtl/feed/checkers/gft_feed_host_checker.sv
dv/feed/unit/host/gft_feed_host_harness.sv
