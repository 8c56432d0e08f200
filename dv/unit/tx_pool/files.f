rtl/gft_pkg.sv
rtl/tx/gft_txc_pkg.sv
rtl/common/gft_ram_sp.sv
rtl/common/gft_ram_1r1w.sv
rtl/common/gft_fifo.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/checkers/gft_fifo_checker.sv
rtl/tx/gft_tx_pool_cells.sv
rtl/tx/gft_tx_pool_lists.sv
rtl/tx/gft_tx_pool.sv
rtl/checkers/gft_tx_pool_checker.sv
dv/unit/tx_pool/gft_tx_pool_harness.sv
