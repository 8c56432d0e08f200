rtl/gft_pkg.sv
rtl/rx/gft_rxp_pkg.sv
rtl/common/gft_ram_sp.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/gft_fifo.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/rx/gft_rx_ooo.sv
rtl/rx/gft_rx_buffer_read.sv
rtl/rx/gft_rx_window.sv
rtl/rx/gft_rx_buffer.sv
rtl/checkers/gft_fifo_checker.sv
rtl/checkers/gft_rx_buffer_checker.sv
dv/unit/rx_buffer/gft_rx_buffer_harness.sv
