Unit interfaces
===============

The port lists below are the contract between the units; every unit page in ``doc/units/``
refines its own behaviour but keeps these ports. Types in ``code`` come from
``acg_pkg`` or from ``ACG_TYPEDEF_CORE(Cfg)`` in ``acg/acg_types.svh`` and are passed as type
parameters of the same name. ``NP`` = ``num_ports``, ``NB`` = ``num_bands``, ``NL`` =
``num_lanes``, ``NC`` = ``num_channels``, ``NF`` = ``num_fingers``, ``NR`` = ``num_profiles``.
Unless a latency is given, a ``*_valid``/``*_ready`` pair is a valid/ready handshake: valid does
not wait for ready, and once high, valid and payload hold until the transfer.

Front end: ``acg_frontend``
---------------------------

Sample clocks in, core clock out. One conditioner ``acg_fe_port`` per port in its own sample
domain, its asynchronous FIFO, and per band a band writer in the core domain.

.. code-block:: text

   clk_core_i, rst_core_ni                      core clock and synchronized reset
   rf_clk_i[NP], rf_rst_ni[NP]                  sample clocks, synchronized resets
   test_mode_i                                  scan: crossing clear handshakes bypassed
   rf_valid_i[NP], rf_i_i[NP][B], rf_q_i[NP][B] RF pins (B = port_sample_bits)
   time_capture_i                               asynchronous strobe
   fe_cfg_i[NP]       : fe_cfg_t                register FE_CFG (applied at band enable)
   fe_clr_i[NP]       : fe_clr_t                W1C clear pulses and the histogram hold
   fe_stat_o[NP]      : fe_stat_t               status as the registers show it
   band_ctrl_i[NB]    : band_ctrl_t             register BAND_CTRL
   band_evt_o[NB]     : band_evt_t              running level; refused and overflow-stop
                                                events; stop event with its cause
   band_decim_o[NB]   : logic [5:0]             decimation factor D of each running band
   band_wr_valid_o[NB]                          one word per valid, no back-pressure
   band_wr_sos_o[NB]                            first word after a band start
   band_wr_word_o[NB] : sbuf_word_t

Sample buffer: ``acg_sbuf`` (one per band)
------------------------------------------

.. code-block:: text

   clk_i, rst_ni
   band_run_i                                   band running (from band_evt_o.running)
   wr_valid_i, wr_sos_i, wr_word_i : sbuf_word_t   never back-pressured
   status_o           : band_status_t           running and wr_idx, updated the cycle after
                                                the write reaches the RAM
   rd_req_valid_i[NRP], rd_req_ready_o[NRP], rd_req_i[NRP] : sbuf_rd_req_t
   rd_rsp_valid_o[NRP], rd_rsp_ready_i[NRP], rd_rsp_o[NRP] : sbuf_rd_rsp_t
   rd_abort_i[NRP]                              one-cycle pulse: end the current burst

``NRP = num_lanes + 2``: port l < NL is lane l, port NL the acquisition engine, port NL+1 the
snapshot engine. A lane port sustains one group per cycle once a burst has started and has at
most two bursts accepted (the running one and the next), so a lane can prefetch its next slot.

Correlator lane: ``acg_lane`` (one per lane; contains ``acg_codegen`` and ``acg_chanram``)
-----------------------------------------------------------------------------------------

.. code-block:: text

   clk_i, rst_ni
   slot_grant_valid_i, slot_grant_ready_o, slot_grant_i : slot_grant_t
   slot_done_valid_o, slot_done_o : slot_done_t      one per granted slot, no back-pressure
   rd_req_valid_o[NB], rd_req_ready_i[NB], rd_req_o : sbuf_rd_req_t   a read port per band
   rd_rsp_valid_i[NB], rd_rsp_ready_o[NB], rd_rsp_i[NB] : sbuf_rd_rsp_t
   rd_abort_o[NB]
   ram_cmd_valid_i, ram_cmd_ready_o, ram_cmd_i : chan_ram_cmd_t    from the scheduler
   ram_rdback_valid_o, ram_rdback_o : chan_rdback_t   answer to ChanRamRead, one cycle pulse
   loop_upd_valid_i, loop_upd_ready_o, loop_upd_i : loop_upd_t
   loop_upd_stored_o                            pulse: the update was stored (its generation is
                                                the channel's current one), to the scheduler
   profiles_i[NR][NF] : finger_func_t           finger-profile table (static per use)
   mcode_wr_valid_i, mcode_wr_ready_o, mcode_wr_i : mcode_wr_t
   epoch_out_valid_o, epoch_out_ready_i, epoch_out_o : epoch_out_t
   busy_o                                       a channel occupies the arithmetic stages

The lane serves global channels ``c`` with ``c mod NL`` equal to its index; the channel RAM
addresses them by ``c / NL``. A grant of ``first`` initializes the context from the start
values the last ``ChanRamStart`` wrote. A slot runs a whole number of pre-integration
windows: ``floor(max_groups / W) * W`` groups with ``W = preint_samples / lane_samples``
(``max_groups >= W`` is required; the scheduler's ``SlotGroupsMin`` guarantees it), fewer when
the epoch boundary or an overrun ends it. ``slot_done_o.next_idx`` is the first sample the
channel's next slot must read. ``epoch_out_o.gen`` is the channel's run generation (kept by the
channel state RAM, incremented by every ``ChanRamStart``); a loop update of another generation
is dropped.

Channel scheduler: ``acg_sched`` (one per lane)
-----------------------------------------------

.. code-block:: text

   clk_i, rst_ni
   host_cmd_valid_i, host_cmd_ready_o, host_cmd_i : host_cmd_t   from acg_sched_cmd_arb
   host_cmd_done_o, host_cmd_refused_o          exactly one one-cycle pulse per accepted command
   readback_valid_o, readback_o : readback_t    with host_cmd_done_o of a READ
   ram_cmd_valid_o, ram_cmd_ready_i, ram_cmd_o : chan_ram_cmd_t
   ram_rdback_valid_i, ram_rdback_i : chan_rdback_t
   slot_grant_valid_o, slot_grant_ready_i, slot_grant_o : slot_grant_t
   slot_done_valid_i, slot_done_i : slot_done_t
   band_status_i[NB] : band_status_t
   band_decim_i[NB]  : logic [5:0]
   mcode_loaded_i[mcode_slots]                  memory-code slots written since reset
   ho_pool_i[NC/NL]                             handover pool bit of each local channel
   loop_upd_valid_i, loop_upd_i : loop_upd_t    pulse: an update the lane stored (loop gate)
   slot_granted_o                               pulse: a grant taken by the lane (LANE_SLOTS)
   chan_state_o[NC/NL] : chan_state_e           state of local channel k = global k*NL + lane
   evt_overrun_o, evt_cfg_error_o               one-cycle events for IRQ_STATUS
   drain_i                                      level: grant no slot that opens an epoch;
                                                refuse START and HANDOVER
   parked_o                                     registered level: nothing granted or in
                                                flight, every running channel at a boundary
   park_stop_i                                  pulse: running and starting channels to
                                                ChanQuiesced, no overrun event

START validates the configuration (see :doc:`architecture`, overrun and errors); a refused START
answers ``host_cmd_done_o`` with the channel in ``ChanCfgError``; ``host_cmd_refused_o`` is for
commands refused by the register rules of :doc:`registers` (wrong state, unknown operation), for
a ``ChanCmdHandover`` whose channel has its ``ho_pool_i`` bit clear at the check, for START and
HANDOVER while ``drain_i`` is high, and for a START whose band stopped or started between its
check and its channel RAM handshake. ``slot_grant_o.max_groups`` is up to ``SlotGroupsMax`` =
4,096 groups (``SlotGroupsWidth`` = 13 bits, also the width of ``sbuf_rd_req_t.num_groups``): a
slot normally runs a whole epoch (:doc:`units/sched`). ``drain_i``, ``parked_o`` and
``park_stop_i`` are driven and used by power control in ``acg_top``; tied off (0, unused) they
leave the scheduler as before.

Command arbiter: ``acg_sched_cmd_arb`` (one per lane)
-----------------------------------------------------

Between ``acg_regs``, ``acg_acq`` and ``acg_sched`` of each lane, in ``acg_top``.

.. code-block:: text

   clk_i, rst_ni
   host_cmd_valid_i, host_cmd_ready_o, host_cmd_i : host_cmd_t   acg_regs host_cmd_*[l]
   host_cmd_done_o, host_cmd_refused_o, host_readback_valid_o, host_readback_o : readback_t
   ho_cmd_valid_i, ho_cmd_ready_o, ho_cmd_i : host_cmd_t         acg_acq ho_cmd_*[l]
   ho_cmd_done_o, ho_cmd_refused_o
   cmd_valid_o, cmd_ready_i, cmd_o : host_cmd_t                  the scheduler's command port
   cmd_done_i, cmd_refused_i, readback_valid_i, readback_i : readback_t

With no command in flight a valid host command is offered first, else the handover command; an
offer is held until taken; from the transfer to the scheduler's done or refused pulse nothing
else is offered; each answer goes only to the requester of the command (:doc:`units/sched`).

Register access: ``acg_axil_sub`` and ``acg_regs``
-------------------------------------------------

``acg_axil_sub`` (bus and core clocks) is the AXI4-Lite subordinate. It accepts one access at a
time, carries it to the core clock as ``reg_req_t`` through ``acg_cdc_bundle`` and the answer
back as ``reg_rsp_t``; ``error`` becomes SLVERR.

.. code-block:: text

   clk_bus_i, rst_bus_ni, axil_req_i : axil_req_t, axil_rsp_o : axil_rsp_t
   clk_core_i, rst_core_ni
   reg_req_valid_o, reg_req_o : reg_req_t       one-cycle pulse, one access outstanding
   reg_rsp_valid_i, reg_rsp_i : reg_rsp_t       one-cycle pulse answering it
   test_mode_i                                  scan: reset synchronizers and crossing
                                                clear handshakes bypassed (default 0)

``acg_regs`` (core clock) is the register file of :doc:`registers`. It forwards the DMA,
loop-engine and acquisition windows unchanged (the full address, one access outstanding) and
waits for their answer; each window answers every forwarded access, across its own resets.

.. code-block:: text

   clk_i, rst_ni
   quiesced_i                                   acg_qch quiesced_o: refuse work-starting writes
   idle_o                                       no work-starting write pending or settling
   work_refused_o                               pulse: such a write refused (acg_qch wake_i)
   reg_req_valid_i, reg_req_i, reg_rsp_valid_o, reg_rsp_o
   fe_cfg_o[NP], fe_clr_o[NP], fe_stat_i[NP]
   band_ctrl_o[NB], band_evt_i[NB], band_status_i[NB]
   host_cmd_valid_o[NL], host_cmd_ready_i[NL], host_cmd_o : host_cmd_t   to lane c mod NL
   host_cmd_done_i[NL], host_cmd_refused_i[NL], readback_valid_i[NL], readback_i[NL]
   chan_state_i[NL][NC/NL] : chan_state_e
   evt_overrun_i[NL], evt_cfg_error_i[NL]
   profiles_o[NR][NF] : finger_func_t
   mcode_wr_valid_o, mcode_wr_ready_i, mcode_wr_o : mcode_wr_t   to every lane at once
   mcode_loaded_o[mcode_slots]                  slot s written since reset, to the schedulers
   lane_busy_i[NL], lane_slot_i[NL]             performance counter events
   dma_req_valid_o, dma_req_o : reg_req_t       window 0x08000..0x08FFF to acg_dma, pulse
   dma_rsp_valid_i, dma_rsp_i : reg_rsp_t       its answer, pulse (no timeout)
   loop_req_valid_o, loop_req_o : reg_req_t     window 0x0A000..0x0AFFF to acg_loop, pulse
   loop_rsp_valid_i, loop_rsp_i : reg_rsp_t     its answer, pulse (no timeout)
   acq_req_valid_o, acq_req_o : reg_req_t       window 0x0C000..0x0CFFF to acg_acq, pulse
   acq_rsp_valid_i, acq_rsp_i : reg_rsp_t       its answer, pulse (within 2 cycles)
   evt_ring_i[3], evt_dma_error_i, evt_lock_i   event pulses: IRQ_STATUS[10:8], [3], [24]
   evt_acq_error_i, evt_job_done_i              event pulses: IRQ_STATUS[5], [16]
   irq_job_done_o, irq_ring_o, irq_lock_o, irq_error_o

Power control: ``acg_pwr``
--------------------------

Core clock; one flop on the bus clock (the wake request). Quiesce sequence, clock-gate
enables and the register window 0x07000 .. 0x07FFF (decoded here; ``acg_regs`` forwards it
unchanged): :doc:`units/pwr`. ``NU`` = ``8 + NL`` clock-gate units, indexed as the bits of
``PWR_CG_EN`` (0, 1 band buffers, 2 acquisition, 3 loop engine with lock unit, 4 DMA core
side, 8 + l lane l; 5 .. 7 and absent bands unused).

.. code-block:: text

   clk_i, rst_ni                                core clock, core reset
   clk_bus_i, rst_bus_ni                        bus clock, bus reset (wake flop; the bus reset
                                                is also a DMA clock-gate activity term)
   test_mode_i                                  scan: every clock-gate enable forced on
   qreq_ni, qaccept_no, qdeny_o, qactive_o      Q-Channel pins (qactive_o: core OR bus flop)
   axil_aw_valid_i, axil_ar_valid_i             AXI4-Lite address valids at the pins (bus)
   drain_o                                      level: drain, flush or stop step
   quiesced_o                                   level: Q_STOPPED (and Q_EXIT)
   refuse_work_o                                drain_o or quiesced_o: acg_regs quiesced_i,
                                                acg_acq drain_i, handover refusal
   dma_drain_o                                  level: flush step to Q_EXIT, acg_dma drain_i
   work_refused_i                               pulse: acg_regs refused a work-starting write
   regs_idle_i                                  acg_regs idle_o
   block_idle_i                                 registered block idle (QACTIVE's core term)
   acq_idle_i, snap_idle_i                      drained terms (idle_o of each unit)
   lock_idle_i, loop_idle_i
   parked_i                                     lanes parked (registered)
   dma_drained_i, dma_drain_blocked_i[2]        acg_dma drained_o, drain_blocked_o
   chan_state_i[NL][NC/NL] : chan_state_e       channel states (PWR_QSTOP, stop step)
   band_running_i[NB]                           band running levels (stop step)
   park_stop_o                                  pulse: stop the parked channels
   band_stop_o                                  pulse: stop every running band (quiesce)
   cg_act_i[NU], cg_pulse_i[NU]                 per unit: activity terms, pulse-only inputs
   cg_en_o[NU]                                  per unit: clock-gate enable
   reg_req_valid_i, reg_req_i, reg_rsp_valid_o, reg_rsp_o   window, pulses, answer in 1 cycle

The DMA, acquisition and front-end hooks:

.. code-block:: text

   acg_dma       drain_i                        level: send partial bursts now, raise the
                                                threshold event for records exposed and not
                                                yet covered by one
                 drained_o                      nothing held, queued or in flight, every B
                                                received (core and bus side), no blocking
                                                condition now or on drain_blocked_o
                 drain_blocked_o[2]             [0] a ring stopped on an error, [1] a running
                                                ring with no free slot and a record offered
                 evt_pending_o                  records exposed and not yet covered by a
                                                threshold event (a clock-gate activity term)
   acg_acq       drain_i                        level: start no descriptor fetch; idle_o is
                                                the drained term
   acg_frontend  quiesce_stop_i                 pulse: every running band stops,
                                                band_stop_e BandStopQuiesce
   acg_regs      pwr_req_valid_o, pwr_req_o     window 0x07000..0x07FFF to acg_pwr, pulse
                 pwr_rsp_valid_i, pwr_rsp_i     its answer, pulse (one cycle later)

Results DMA: ``acg_dma``
------------------------

Core and bus clocks. Record assembly and the ring engine run on the core clock; only the AXI4
channels run on the bus clock, behind asynchronous FIFOs. The ring registers (0x08000 ..
0x08FFF of :doc:`registers`) are decoded here: ``acg_regs`` forwards that window unchanged.

.. code-block:: text

   clk_core_i, rst_core_ni, clk_bus_i, rst_bus_ni
   epoch_valid_i, epoch_ready_o, epoch_i : epoch_rec_in_t   one stream, from acg_loop rec_*;
                                                            held while the ring has room: below
   map_valid_i, map_ready_o, map_i : rec_beat_t         correlation-map ring input
   snap_valid_i, snap_ready_o, snap_i : rec_beat_t      snapshot ring input
   rd_req_valid_i, rd_req_ready_o, rd_req_i : dma_rd_req_t   read client (descriptor fetch)
   rd_rsp_valid_o, rd_rsp_ready_i, rd_rsp_o : dma_rd_rsp_t
   reg_req_valid_i, reg_req_i : reg_req_t               ring register window, one-cycle pulse
   reg_rsp_valid_o, reg_rsp_o : reg_rsp_t               answer, one-cycle pulse
   axi_req_o : axi_req_t, axi_rsp_i : axi_rsp_t         AXI4 manager (bus clock)
   evt_ring_o[3]                                        coalesced threshold events per ring
   evt_error_o                                          a ring stopped on an AXI error, or a
                                                        read burst answered with an error
   idle_o                                               no record queued, no burst in flight
                                                        (core and bus side)
   test_mode_i                                          scan: reset synchronizers and crossing
                                                        clear handshakes bypassed (default 0)

``epoch_ready_o`` is high whenever the epoch-record queue has room for the record offered. When
it has none, the record waits (``epoch_ready_o`` low) as long as the epoch ring has a free slot
for it, so that memory back-pressure holds the loop engine (and through it the lanes) rather
than losing records; only when no slot is free (every slot holds an unread or queued record) is
the record accepted and dropped, counted in the ring's DROPPED register. A ring that does not
run accepts and discards every record. ``map_ready_o`` and ``snap_ready_o`` are low while their
queue has no room. The unit page (:doc:`units/dma`, "When a record is dropped") lists every
case that counts.

Ring registers (0x08000 + 0x40 * r; r = 0 epoch, 1 correlation map, 2 snapshot):

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - +0x00
     - RING_BASE_LO = 0
     - RW
     - base address [31:0]; bits [11:0] must be 0
   * - +0x04
     - RING_BASE_HI = 0
     - RW
     - base address [39:32] in [7:0]; bits [31:8] must be 0
   * - +0x08
     - RING_CTRL = 0
     - RW
     - [0] enable, [12:8] log2 of the slot count (1..16), [31:16] coalescing count
       (threshold event when this many records have been exposed since the last event; 0 =
       every record)
   * - +0x0C
     - RING_TIMEOUT = 0
     - RW
     - coalescing timeout in core cycles: a threshold event also fires this long after the
       first record exposed since the last event (0 = off)
   * - +0x10
     - RING_WR = 0
     - RO
     - hardware write index
   * - +0x14
     - RING_RD = 0
     - RW
     - host read index; while running, a value outside RING_WR - 2^size .. RING_WR answers
       SLVERR
   * - +0x18
     - RING_STATUS = 0
     - RO / W1C
     - [0] running (RO), [1] stopped on error (W1C), [2] enable refused (W1C), [3] full (RO)
   * - +0x1C, +0x20
     - RING_ERR_ADDR_LO, _HI
     - RO
     - address of the burst that returned the error
   * - +0x24
     - RING_ERR_RESP
     - RO
     - [1:0] the response (SLVERR or DECERR), [8] valid
   * - +0x28
     - RING_DROPPED
     - RO
     - records dropped (no free slot and no queue room, offered while stopped on an error,
       discarded at the end of a run), saturating

The read-channel error log (RD_ERR_ADDR, RD_ERR_RESP, RD_ERR_COUNT at 0x08100; :doc:`registers`)
records read bursts answered with SLVERR or DECERR; each also pulses ``evt_error_o``.

Enabling a ring with a misaligned base, a base beyond 40 bits, a size code outside 1..16, or a
size that takes the ring's end beyond 2^40 is refused (status bit 2, interrupt bit 3 of
IRQ_STATUS is not set for a refusal). Enabling sets RING_WR and RING_RD to 0. Writing
RING_CTRL while running changes only the coalescing count. Disabling stops the ring after the
bursts in flight complete; records not yet written are dropped.

Lock, C/N0 and bit-sync unit: ``acg_lock``
------------------------------------------

Core clock. Sits between the lanes and the tracking-loop engine: it takes every closed epoch of
every lane, updates the channel's lock detectors, C/N0 estimator, bit or symbol synchronization
and symbol integration (per-channel state in RAM, a time-shared datapath), and hands the epoch
with its results (``lock_info_t``, :doc:`units/lock`) to the loop engine as one stream. The loop
engine uses the results of epoch e for epoch e itself (profile selection, the long coherent
integration over a symbol, the false-lock correction) and passes them into the epoch record.
Its register window (0x0B000 .. 0x0BFFF) is decoded here; ``acg_regs`` forwards it unchanged.

.. code-block:: text

   clk_i, rst_ni
   epoch_valid_i[NL], epoch_ready_o[NL], epoch_i[NL] : epoch_out_t     from the lanes
   out_valid_o, out_ready_i, out_o : lock_epoch_t                     to the loop engine
   reg_req_valid_i, reg_req_i : reg_req_t                             register window, pulse
   reg_rsp_valid_o, reg_rsp_o : reg_rsp_t                             answer, pulse
   evt_lock_o                                                         one-cycle event: IRQ_STATUS
                                                                      bit 24 (lock change,
                                                                      coalesced)
   idle_o                                                             nothing in flight or
                                                                      commanded (Q-Channel)

The unit processes the epochs of one channel in the order the lane emits them and never holds
two epochs of one channel at a time (a lane emits a channel's epochs in order). ``out_o.epoch``
is the epoch unchanged. The per-channel results restart at an epoch with ``epoch_idx = 0`` (a
START or handover) and are never carried from one run generation to the next. The unit's
throughput, with every channel closing its epoch together, keeps the epoch-close-to-write-back
target (at most 1,500 core cycles per channel, counted through this unit and the loop engine).

Tracking-loop engine: ``acg_loop``
----------------------------------

Core clock. Takes every closed epoch, with its lock results, from the lock unit, runs the
discriminators and loop filters of the channel, writes the NCO update into the lane's loop
shadow (timing contract of :doc:`architecture`: the update from epoch e targets boundary e+2)
and passes the epoch with its loop and lock fields on to record assembly. Its register window
(0x0A000 .. 0x0AFFF) is decoded here; ``acg_regs`` forwards it unchanged.

.. code-block:: text

   clk_i, rst_ni
   epoch_valid_i, epoch_ready_o, epoch_i : lock_epoch_t               from the lock unit
   upd_valid_o[NL], upd_ready_i[NL], upd_o[NL] : loop_upd_t           to lane c mod NL
   rec_valid_o, rec_ready_i, rec_o : epoch_rec_in_t                   to record assembly
   reg_req_valid_i, reg_req_i : reg_req_t                             register window, pulse
   reg_rsp_valid_o, reg_rsp_o : reg_rsp_t                             answer, pulse
   idle_o                                                             nothing in flight, queued
                                                                      or commanded (Q-Channel)

``epoch_ready_o`` may be low while the engine cannot take the epoch (an epoch of the same
channel in flight, no free context, a register command running); the lock unit then holds its
output. ``rec_o`` is one stream for all lanes; ``rec_o.band`` is the epoch's ``band`` and
``rec_o.lock`` the lock unit's results of the epoch. A register access is answered one cycle
after its request. The loop update of an epoch does not wait for the record of an earlier
epoch to drain (record assembly takes one record per ``4 + NF/2`` cycles). The engine is
sized so that with every channel closing epochs together the epoch-close-to-write-back target
holds (at most 1,500 core cycles per channel); details in :doc:`units/loop`.

Group-correlator acquisition: ``acg_acq``
-----------------------------------------

Core clock. Parameters: ``Cfg`` and the types ``band_status_t``, ``sbuf_rd_req_t``,
``sbuf_rd_rsp_t``, ``dma_rd_req_t``, ``dma_rd_rsp_t``, ``rec_beat_t``, ``host_cmd_t``,
``chan_idx_t``, ``reg_req_t``, ``reg_rsp_t``. NB = ``num_bands``, NL = ``num_lanes``,
NLoc = ``num_channels / num_lanes`` (local channel k of lane l is channel ``k NL + l``).

.. code-block:: text

   clk_i, rst_ni
   band_status_i[NB] : band_status_t                 write index and run state per band
   rd_req_valid_o[NB], rd_req_ready_i[NB], rd_req_o : sbuf_rd_req_t   acquisition read port of
   rd_rsp_valid_i[NB], rd_rsp_ready_o[NB], rd_rsp_i[NB] : sbuf_rd_rsp_t  each band buffer
   rd_abort_o[NB]
   dma_rd_req_valid_o, dma_rd_req_ready_i, dma_rd_req_o : dma_rd_req_t   DMA read client:
   dma_rd_rsp_valid_i, dma_rd_rsp_ready_o, dma_rd_rsp_i : dma_rd_rsp_t   descriptors, codes
   map_valid_o, map_ready_i, map_o : rec_beat_t       correlation-map ring: map and job records
   ho_cmd_valid_o[NL], ho_cmd_ready_i[NL], ho_cmd_o : host_cmd_t   handover commands per lane
   ho_cmd_done_i[NL], ho_cmd_refused_i[NL]            the scheduler's answer (one pulse each)
   chan_state_i[NL][NLoc] : chan_state_e              channel states
   ho_pool_o[NL][NLoc]                                handover pool bits to the schedulers
   grant_first_i[NL], grant_chan_i[NL] : chan_idx_t   a slot grant with first = 1 handshaken
   reg_req_valid_i, reg_req_i, reg_rsp_valid_o, reg_rsp_o   register window 0x0C000
                                                      (pulses, answered within 2 cycles)
   evt_job_done_o, evt_error_o                        one-cycle events (IRQ bits 16, 5)
   idle_o                                             ACQ_STATUS idle

A handover command is ``host_cmd_t`` with ``op = ChanCmdHandover``; its valid stays high until
ready, its payload stable; the unit has at most one command outstanding and waits for
``ho_cmd_done_i`` or ``ho_cmd_refused_i`` of that lane before the next.

The schedulers take host commands (from ``acg_regs``) and handover commands through one
arbiter per lane (``acg_sched_cmd_arb``): a waiting host command goes first; each command's
answer is returned to the port that issued it. ``ChanCmdHandover`` is refused like START and also
when the channel's ``ho_pool_i`` bit is clear at the check.

Snapshot capture: ``acg_snap``
------------------------------

Core clock. Parameters: ``Cfg`` and the types ``band_status_t``, ``sbuf_rd_req_t``,
``sbuf_rd_rsp_t``, ``rec_beat_t``, ``reg_req_t``, ``reg_rsp_t``. Behaviour: :doc:`units/snap`.

.. code-block:: text

   clk_i, rst_ni
   band_status_i[NB] : band_status_t                 write index and run state per band
   band_port_i[NB]   : logic [1:0]                   source port of each band (BAND_CTRL)
   band_decim_i[NB]  : logic [5:0]                   decimation factor D of each running band
   fe_captured_i[NP]                                 the port holds a time capture (level)
   fe_capture_i[NP]  : port_count_t                  captured port count (TIME_CAPTURE)
   fe_start_tag_i[NP] : port_count_t                 port count of band sample 0 (START_TAG)
   rd_req_valid_o[NB], rd_req_ready_i[NB], rd_req_o : sbuf_rd_req_t   snapshot read port of
   rd_rsp_valid_i[NB], rd_rsp_ready_o[NB], rd_rsp_i[NB] : sbuf_rd_rsp_t  each band buffer
   snap_valid_o, snap_ready_i, snap_o : rec_beat_t   snapshot ring input of acg_dma
   reg_req_valid_i, reg_req_i, reg_rsp_valid_o, reg_rsp_o   register window 0x0D000
                                                     (pulses, answered 2 cycles later)
   evt_error_o                                       one-cycle event: IRQ_STATUS bit 6
   idle_o                                            no snapshot armed or running (not busy)

``rd_req_o`` is shared by the bands; only the selected band's valid is raised. The snapshot read
port's abort input is held low at ``acg_top``: the unit drains every burst it requested. The
``fe_*`` inputs are the ``captured``, ``time_capture`` and ``start_tag`` fields of the front
end's ``fe_stat_o``. ``acg_regs`` forwards the window 0x0D000 .. 0x0DFFF unchanged (``snap_req_*``,
``snap_rsp_*``, answered within two cycles) and takes ``evt_error_o`` as ``evt_snap_error_i``;
``idle_o`` joins the block idle that the Q-Channel accepts on.
