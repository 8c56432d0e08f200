rtl/checkers/gft_fifo_checker.sv
rtl/checkers/gft_mac_rx_checker.sv
rtl/checkers/gft_mac_tx_checker.sv
rtl/checkers/gft_pcs_rx_checker.sv
rtl/checkers/gft_pcs_tx_checker.sv
rtl/checkers/gft_regs_checker.sv
rtl/checkers/gft_rx_buffer_checker.sv
rtl/checkers/gft_rx_window_checker.sv
rtl/checkers/gft_session_table_checker.sv
rtl/checkers/gft_slowpath_checker.sv
rtl/checkers/gft_tcp_rx_checker.sv
rtl/checkers/gft_tcp_tx_checker.sv
rtl/checkers/gft_tx_arb_checker.sv
rtl/checkers/gft_tx_block_checker.sv
rtl/checkers/gft_tx_frame_checker.sv
rtl/checkers/gft_tx_template_checker.sv
rtl/checkers/gft_tx_header_checker.sv
rtl/checkers/gft_tx_pool_checker.sv
