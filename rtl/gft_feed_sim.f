// Feed handler, simulation list: design, RAM macro models and checkers
-f rtl/gft_feed.f
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeregfile_128x64.sv
-f rtl/feed/gft_feed_checkers.f
