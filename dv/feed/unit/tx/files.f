rtl/gft_pkg.sv
rtl/common/gft_crc32_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/gft_fifo.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/tx/gft_pcs_tx.sv
rtl/feed/gft_feed_request.sv
rtl/feed/gft_feed_tx.sv
rtl/checkers/gft_fifo_checker.sv
rtl/checkers/gft_pcs_tx_checker.sv
rtl/feed/checkers/gft_feed_request_checker.sv
rtl/feed/checkers/gft_feed_tx_checker.sv
dv/feed/unit/tx/gft_feed_tx_tb.sv
