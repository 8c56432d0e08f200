-f rtl/gft_feed_sim.f
