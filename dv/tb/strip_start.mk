# Strip pass start at the top level: strip latency and the stream rule
# The test macro comes from bin.mk, which is read first.

# A strip pass on a block just out of the power-up reset, idle for 6,000 clocks after a frame
# pass, and just after ABORT_DONE, its beats sent from the RING_TAIL write on
$(eval $(call bin_top_test,top_strip_start_idle,strip_start_idle,strip_on_idle_block))

# A strip pass posted with two frame passes of 128 x 128, its beats right behind the second
# frame pass's TLAST, four scenes
$(eval $(call bin_top_test,top_strip_start_queued,strip_start_queued,strip_behind_frames))
$(eval $(call bin_top_test,top_strip_start_queued_b,strip_start_queued,strip_behind_frames_b))
$(eval $(call bin_top_test,top_strip_start_queued_c,strip_start_queued,strip_behind_frames_c))
$(eval $(call bin_top_test,top_strip_start_queued_d,strip_start_queued,strip_behind_frames_d))
