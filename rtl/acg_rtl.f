// Acadia-GNSS RTL sources in dependency order. Paths are relative to the repository root.
// The configuration file lists (rtl/acg_handset.f, rtl/acg_wearable.f) include this one.
+incdir+rtl/include

// Shared definitions
rtl/pkg/acg_pkg.sv

// Technology: behavioural models (the ASAP7 mapping replaces this group)
rtl/tech/behav/acg_tech_sync.sv
rtl/tech/behav/acg_tech_clk_gate.sv
rtl/tech/behav/acg_tech_ram_1p.sv
rtl/tech/behav/acg_tech_ram_2p.sv
rtl/tech/behav/acg_tech_ram_2clk.sv

// Common cells
rtl/common/acg_sync.sv
rtl/common/acg_rst_sync.sv
rtl/common/acg_cdc_clear.sv
rtl/common/acg_pulse_sync.sv
rtl/common/acg_cdc_bundle.sv
rtl/common/acg_fifo_async_src.sv
rtl/common/acg_fifo_async_dst.sv
rtl/common/acg_fifo_async.sv
rtl/common/acg_fifo_sync.sv
rtl/common/acg_stream_reg.sv
rtl/common/acg_skid_buf.sv
rtl/common/acg_arb_rr.sv
rtl/common/acg_arb_fixed.sv
rtl/common/acg_ram_1p.sv
rtl/common/acg_ram_2p.sv
rtl/common/acg_ram_2clk.sv
rtl/common/acg_fifo_async_ram.sv
rtl/common/acg_clk_gate.sv

// Front-end conditioner (sample clock) and band writer (core clock)
rtl/frontend/acg_fe_pkg.sv
rtl/frontend/acg_fe_coef_pkg.sv
rtl/frontend/acg_fe_blank.sv
rtl/frontend/acg_fe_hist.sv
rtl/frontend/acg_fe_fir.sv
rtl/frontend/acg_fe_requant.sv
rtl/frontend/acg_fe_pack.sv
rtl/frontend/acg_fe_port_stat.sv
rtl/frontend/acg_fe_port.sv
rtl/frontend/acg_fe_ctrl.sv
rtl/frontend/acg_fe_band_wr.sv
rtl/frontend/acg_frontend.sv

// Sample buffer
rtl/sbuf/acg_sbuf_rd.sv
rtl/sbuf/acg_sbuf.sv

// Code generator
rtl/codegen/acg_codegen_pkg.sv
rtl/codegen/acg_codegen_nco.sv
rtl/codegen/acg_codegen_mcode.sv
rtl/codegen/acg_codegen_fingers.sv
rtl/codegen/acg_codegen_seek.sv
rtl/codegen/acg_codegen.sv

// Correlator lane and channel state RAM
rtl/lane/acg_lane_pkg.sv
rtl/chanram/acg_chanram.sv
rtl/lane/acg_lane_apply.sv
rtl/lane/acg_lane_carrier.sv
rtl/lane/acg_lane_slot.sv
rtl/lane/acg_lane_mac.sv
rtl/lane/acg_lane_mix.sv
rtl/lane/acg_lane_wb.sv
rtl/lane/acg_lane.sv

// Channel scheduler
rtl/sched/acg_sched_min_tree.sv
rtl/sched/acg_sched_chan.sv
rtl/sched/acg_sched_key.sv
rtl/sched/acg_sched_pick.sv
rtl/sched/acg_sched_grant.sv
rtl/sched/acg_sched_cmd.sv
rtl/sched/acg_sched.sv
rtl/sched/acg_sched_cmd_arb.sv

// Lock, C/N0 and bit-sync unit
rtl/lock/acg_lock_log_pkg.sv
rtl/lock/acg_lock_pkg.sv
rtl/lock/acg_lock_regs.sv
rtl/lock/acg_lock_front.sv
rtl/lock/acg_lock_srch.sv
rtl/lock/acg_lock_cn0.sv
rtl/lock/acg_lock.sv

// Tracking-loop engine
rtl/loop/acg_loop_pkg.sv
rtl/loop/acg_loop_cordic.sv
rtl/loop/acg_loop_div.sv
rtl/loop/acg_loop_mul.sv
rtl/loop/acg_loop_front.sv
rtl/loop/acg_loop_intake.sv
rtl/loop/acg_loop_filt.sv
rtl/loop/acg_loop_out.sv
rtl/loop/acg_loop_regs.sv
rtl/loop/acg_loop.sv

// Group-correlator acquisition
rtl/acq/acg_acq_pkg.sv
rtl/acq/acg_acq_input.sv
rtl/acq/acg_acq_codeload.sv
rtl/acq/acg_acq_replica.sv
rtl/acq/acg_acq_gc.sv
rtl/acq/acg_acq_front.sv
rtl/acq/acg_acq_mixer.sv
rtl/acq/acg_acq_coh.sv
rtl/acq/acg_acq_dump.sv
rtl/acq/acg_acq_peaks.sv
rtl/acq/acg_acq_maprec.sv
rtl/acq/acg_acq_back.sv
rtl/acq/acg_acq_regs.sv
rtl/acq/acg_acq_queue.sv
rtl/acq/acg_acq_check.sv
rtl/acq/acg_acq_job.sv
rtl/acq/acg_acq_issue.sv
rtl/acq/acg_acq_ctrl.sv
rtl/acq/acg_acq_handover.sv
rtl/acq/acg_acq_rec.sv
rtl/acq/acg_acq.sv

// Snapshot capture
rtl/snap/acg_snap_pkg.sv
rtl/snap/acg_snap_div.sv
rtl/snap/acg_snap_regs.sv
rtl/snap/acg_snap_ctrl.sv
rtl/snap/acg_snap_pack.sv
rtl/snap/acg_snap.sv

// Results DMA
rtl/dma/acg_dma_pkg.sv
rtl/dma/acg_dma_beat_fifo.sv
rtl/dma/acg_dma_rec_epoch.sv
rtl/dma/acg_dma_ring_regs.sv
rtl/dma/acg_dma_ring.sv
rtl/dma/acg_dma_wr_issue.sv
rtl/dma/acg_dma_rd_err.sv
rtl/dma/acg_dma_regs.sv
rtl/dma/acg_dma_axi_wr.sv
rtl/dma/acg_dma_axi_rd.sv
rtl/dma/acg_dma.sv

// Registers
rtl/regs/acg_axil_sub.sv
rtl/regs/acg_regs_irq.sv
rtl/regs/acg_regs_perf.sv
rtl/regs/acg_regs_fe.sv
rtl/regs/acg_regs_band.sv
rtl/regs/acg_regs_chan.sv
rtl/regs/acg_regs_code.sv
rtl/regs/acg_regs.sv

// Power control
rtl/pwr/acg_pwr_pkg.sv
rtl/pwr/acg_qch.sv
rtl/pwr/acg_pwr_cg.sv
rtl/pwr/acg_pwr_regs.sv
rtl/pwr/acg_pwr_wake.sv
rtl/pwr/acg_pwr_ho_refuse.sv
rtl/pwr/acg_pwr.sv

// Top level
rtl/top/acg_top.sv
