rtl/gft_pkg.sv
rtl/tx/gft_tx_frame_pkg.sv
rtl/common/gft_ram_sp.sv
rtl/common/models/fakeram7_256x256.sv
rtl/tx/gft_tx_template.sv
rtl/tx/gft_tx_header.sv
rtl/tx/gft_tx_late.sv
rtl/tx/gft_tx_fetch.sv
rtl/tx/gft_tx_block.sv
rtl/tx/gft_tx_pool_copy.sv
rtl/tx/gft_tx_frame_control.sv
rtl/tx/gft_tx_frame.sv
rtl/common/gft_crc32_pkg.sv
rtl/tx/gft_mac_tx.sv
rtl/checkers/gft_tx_frame_checker.sv
rtl/checkers/gft_tx_template_checker.sv
rtl/checkers/gft_tx_header_checker.sv
rtl/checkers/gft_tx_block_checker.sv
rtl/checkers/gft_mac_tx_checker.sv
dv/unit/tx_frame/tb_tx_frame.sv
