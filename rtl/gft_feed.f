// Feed handler, synthesis list
rtl/gft_pkg.sv
rtl/common/gft_crc32_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/feed/gft_feed_out_pkg.sv
rtl/feed/gft_feed_decide_pkg.sv
rtl/common/gft_reset_sync.sv
rtl/common/gft_ram_sp.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/gft_fifo.sv
rtl/rx/gft_pcs_rx_lock.sv
rtl/rx/gft_pcs_rx_decode.sv
rtl/rx/gft_pcs_rx_fault.sv
rtl/rx/gft_pcs_rx.sv
rtl/rx/gft_mac_rx.sv
rtl/tx/gft_pcs_tx.sv
rtl/feed/gft_feed_parse_sum.sv
rtl/feed/gft_feed_parse_delay.sv
rtl/feed/gft_feed_parse.sv
rtl/feed/gft_feed_decide_queue.sv
rtl/feed/gft_feed_decide_timers.sv
rtl/feed/gft_feed_decide_pipe.sv
rtl/feed/gft_feed_decide_events.sv
rtl/feed/gft_feed_decide.sv
rtl/feed/gft_feed_store_list_control.sv
rtl/feed/gft_feed_store_list_bank.sv
rtl/feed/gft_feed_store_list.sv
rtl/feed/gft_feed_store_count.sv
rtl/feed/gft_feed_store_writer.sv
rtl/feed/gft_feed_store_reader.sv
rtl/feed/gft_feed_store_ram.sv
rtl/feed/gft_feed_store.sv
rtl/feed/gft_feed_out_source.sv
rtl/feed/gft_feed_out_fifo.sv
rtl/feed/gft_feed_out_split.sv
rtl/feed/gft_feed_out_stream.sv
rtl/feed/gft_feed_out.sv
rtl/feed/gft_feed_request.sv
rtl/feed/gft_feed_tx.sv
rtl/feed/gft_feed_host_rx.sv
rtl/feed/gft_feed_host_tx.sv
rtl/feed/gft_feed_host.sv
rtl/feed/gft_feed_regs_axil.sv
rtl/feed/gft_feed_regs_counters.sv
rtl/feed/gft_feed_regs_file.sv
rtl/feed/gft_feed_regs.sv
rtl/feed/gft_feed.sv
