rtl/gft_pkg.sv
rtl/common/gft_crc32_pkg.sv
rtl/feed/gft_feed_pkg.sv
rtl/feed/gft_feed_request.sv
rtl/feed/checkers/gft_feed_request_checker.sv
dv/feed/unit/request/gft_feed_request_tb.sv
