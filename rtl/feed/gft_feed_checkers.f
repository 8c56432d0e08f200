// Feed handler, bound checkers
rtl/checkers/gft_fifo_checker.sv
rtl/checkers/gft_pcs_rx_checker.sv
rtl/checkers/gft_mac_rx_checker.sv
rtl/checkers/gft_pcs_tx_checker.sv
rtl/feed/checkers/gft_feed_parse_checker.sv
rtl/feed/checkers/gft_feed_decide_checker.sv
rtl/feed/checkers/gft_feed_store_checker.sv
rtl/feed/checkers/gft_feed_out_checker.sv
rtl/feed/checkers/gft_feed_request_checker.sv
rtl/feed/checkers/gft_feed_tx_checker.sv
rtl/feed/checkers/gft_feed_host_checker.sv
rtl/feed/checkers/gft_feed_regs_checker.sv
