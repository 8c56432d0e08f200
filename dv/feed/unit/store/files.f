rtl/gft_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/common/gft_fifo.sv
rtl/common/gft_ram_sp.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/checkers/gft_fifo_checker.sv
rtl/feed/gft_feed_store_list_control.sv
rtl/feed/gft_feed_store_list_bank.sv
rtl/feed/gft_feed_store_list.sv
rtl/feed/gft_feed_store_count.sv
rtl/feed/gft_feed_store_writer.sv
rtl/feed/gft_feed_store_reader.sv
rtl/feed/gft_feed_store_ram.sv
rtl/feed/gft_feed_store.sv
dv/feed/unit/store/gft_feed_store_harness.sv
rtl/feed/checkers/gft_feed_store_checker.sv
