# The port budgets count from an ideal clock, while the registers behind the
# ports see the whole tree latency, so a unit with many inputs needs more hold
# buffers than the default share allows. The cap is lifted here to keep the
# stated minimum delays rather than loosen them.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
