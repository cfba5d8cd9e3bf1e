# Crossing rule of the coding standard (common cells page): the input of every synchronizer
# cell is driven straight by a flop, with no logic between, so that the destination clock
# samples only clean levels. Run by `make elab` after read_slang --keep-hierarchy of acg_top.
# The synchronizer cells stay unflattened; the reset synchronizers too, whose output is their
# last flop behind the test-mode bypass multiplexer (test mode held at 0: integration
# guide, "Synthesis"). Allowed drivers of a synchronizer input: a flop's Q, a synchronizer's
# or a reset synchronizer's output (flops of that clock), a top-level input pin (the
# asynchronous inputs), a constant. Every bit is checked on its own (splitnets).
hierarchy -top acg_top
proc
setattr -mod -set keep_hierarchy 1 acg_tech_sync$* acg_rst_sync$*
flatten
opt_clean
splitnets
opt_clean
select -set syncs t:acg_tech_sync$*
select -set rst_syncs t:acg_rst_sync$*
select -set sync_in @syncs %x:+[d_i] @syncs %d
select -set flop_q t:$*dff* %x:+[Q] t:$*dff* %d
select -set sync_q @syncs %x:+[q_o] @syncs %d
select -set rst_q @rst_syncs %x:+[rst_no] @rst_syncs %d
select -set bad @sync_in @flop_q %d @sync_q %d @rst_q %d acg_top/i:* %d
# The offending nets and the cells that drive them, before the check fails on them.
select -list @bad @bad %ci1:-$*dff* %u
select -assert-none @bad
