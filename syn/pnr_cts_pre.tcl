# The neighbour's clock latency is set before the tree is built, because the
# flow repairs setup and hold right after building it with no hook between.
# Nothing is timed before that repair, so the ideal clock never sees it.
read_sdc $::env(ERX_CTS_SDC)
