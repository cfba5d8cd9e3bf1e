# Units of acg_top, each a flow run of its own in `make synth` (UNIT=all) and `make pnr`, read by
# the Makefile and by syn/config.mk. Every unit instance under acg_top is one unit, a repeated
# one (band buffer, scheduler, lane) once; acg_pwr holds acg_qch. "glue" is acg_top without
# those instances (syn/acg_unit.tcl): the clock gates, reset synchronizers, command arbiters,
# handover refusal, idle and park detection and the pin-to-struct assignments.
# Smallest first (wearable cell counts); `make pnr` runs them in this order.
ACG_UNITS := acg_axil_sub acg_pwr glue acg_snap acg_frontend acg_sched acg_regs acg_sbuf \
             acg_lock acg_dma acg_loop acg_lane acg_acq

# Parts of a unit too large for one flow run on this machine (syn/config.mk, syn/acg_unit.tcl).
ACG_PARTS_acg_acq := front back rest
