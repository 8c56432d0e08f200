rtl/gft_pkg.sv
rtl/tx/gft_txc_pkg.sv
rtl/rx/gft_rxp_pkg.sv
rtl/ctrl/gft_ctl_pkg.sv
rtl/common/gft_crc32_pkg.sv
rtl/tx/gft_tx_frame_pkg.sv
rtl/common/gft_reset_sync.sv
rtl/common/gft_ram_sp.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/gft_fifo.sv
rtl/tx/gft_mac_tx.sv
rtl/tx/gft_pcs_tx.sv
rtl/tx/gft_tcp_tx.sv
rtl/tx/gft_tcp_tx_arm.sv
rtl/tx/gft_tcp_tx_timer.sv
rtl/tx/gft_tcp_tx_status.sv
rtl/tx/gft_tx_arb.sv
rtl/tx/gft_tx_block.sv
rtl/tx/gft_tx_fetch.sv
rtl/tx/gft_tx_frame_control.sv
rtl/tx/gft_tx_frame.sv
rtl/tx/gft_tx_header.sv
rtl/tx/gft_tx_late.sv
rtl/tx/gft_tx_pool.sv
rtl/tx/gft_tx_pool_cells.sv
rtl/tx/gft_tx_pool_copy.sv
rtl/tx/gft_tx_pool_lists.sv
rtl/tx/gft_tx_template.sv
rtl/rx/gft_mac_rx.sv
rtl/rx/gft_pcs_rx_lock.sv
rtl/rx/gft_pcs_rx_decode.sv
rtl/rx/gft_pcs_rx_fault.sv
rtl/rx/gft_pcs_rx.sv
rtl/rx/gft_rx_store.sv
rtl/rx/gft_rx_window.sv
rtl/rx/gft_rx_buffer.sv
rtl/rx/gft_rx_buffer_read.sv
rtl/rx/gft_rx_ooo.sv
rtl/rx/gft_tcp_rx.sv
rtl/rx/gft_tcp_rx_decide.sv
rtl/rx/gft_tcp_rx_parse.sv
rtl/ctrl/gft_regs.sv
rtl/ctrl/gft_regs_axil.sv
rtl/ctrl/gft_regs_counters.sv
rtl/ctrl/gft_regs_file.sv
rtl/ctrl/gft_session_table.sv
rtl/ctrl/gft_slow_rx_fifo.sv
rtl/ctrl/gft_slow_tx_fifo.sv
rtl/ctrl/gft_slowpath.sv
rtl/gft_toe.sv
