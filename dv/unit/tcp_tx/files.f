rtl/gft_pkg.sv
rtl/tx/gft_txc_pkg.sv
rtl/tx/gft_tcp_tx_arm.sv
rtl/tx/gft_tcp_tx_timer.sv
rtl/tx/gft_tcp_tx_status.sv
rtl/tx/gft_tcp_tx.sv
rtl/checkers/gft_tcp_tx_checker.sv
dv/unit/tcp_tx/gft_tcp_tx_harness.sv
