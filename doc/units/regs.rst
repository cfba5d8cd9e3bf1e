Register access (``acg_axil_sub``, ``acg_regs``)
================================================

The AXI4-Lite subordinate takes one access at a time on the bus clock and carries it to the
core clock; the register file there implements :doc:`../registers`.

Files: ``rtl/regs/acg_axil_sub.sv`` (bus side, both crossings, core side),
``rtl/regs/acg_regs.sv`` (request register, region decode, response), and one block per region:
``acg_regs_irq.sv`` (0x00000), ``acg_regs_fe.sv`` (0x01000), ``acg_regs_band.sv`` (0x02000),
``acg_regs_chan.sv`` (0x03000), ``acg_regs_code.sv`` (0x04000 and 0x05000),
``acg_regs_perf.sv`` (0x06000); the windows 0x07000 (power control), 0x08000 (ring
registers), 0x0A000 (loop engine), 0x0B000 (lock unit), 0x0C000 (acquisition) and 0x0D000
(snapshot capture) are forwarded from ``acg_regs.sv`` to ``acg_pwr``, ``acg_dma``, ``acg_loop``,
``acg_lock``, ``acg_acq`` and ``acg_snap``.
The Q-Channel device is part of power control (:doc:`pwr`).

AXI4-Lite subordinate (``acg_axil_sub``)
----------------------------------------

Bus side
   A five-state machine on ``clk_bus_i``:

   .. list-table::
      :header-rows: 1

      * - state
        - action
      * - ``BusIdle``
        - accept a write when AW and W are both valid (AWREADY and WREADY together, in the
          same cycle) or a read when AR is valid; when both wait, the kind not served last goes
          first. The access is stored as ``reg_req_t`` (reads carry ``wdata = 0``,
          ``wstrb = 0``)
      * - ``BusSend``
        - offer the access to the request crossing until it takes it
      * - ``BusWait``
        - wait for the answer; SLVERR if the core domain was reset since the access was sent
      * - ``BusWriteRsp``
        - offer B (OKAY, or SLVERR when ``error``) until BREADY
      * - ``BusReadRsp``
        - offer R (data, or 0 with SLVERR) until RREADY

   AWREADY, WREADY and ARREADY are high only in ``BusIdle`` and only together with the valid
   they answer (a combinational path from the VALID inputs, which AXI allows); B and R come
   from registers.

Crossings
   Two ``acg_cdc_bundle`` instances: ``reg_req_t`` (57 bits) bus to core, ``reg_rsp_t`` (33
   bits) core to bus, with the constraints of that cell (:doc:`../common_cells`). No other
   signal crosses; no reset crosses either (below).

Core side
   The request crossing's one-cycle pulse sets ``core_pend``; the access is offered to the
   register file as a registered one-cycle ``reg_req_valid_o`` when the register file owes no
   answer (``core_busy``), and its answer waits in a holding register until the response
   crossing takes it.

Resets
   Every flop is reset by its own side's reset only (``rst_bus_ni`` on the bus side,
   ``rst_core_ni`` on the core side). The other side's reset reaches a side as data: the clear
   of the request crossing's clear handshake, ``src_clear_o`` on the bus side and
   ``dst_clear_o`` on the core side (:doc:`../common_cells`, ``acg_cdc_bundle``), flops of that
   side's clock that rise ``Stages`` to ``Stages + 1`` edges after the other side's reset
   asserts and fall when the handshake completes after its release. So no output of either side
   changes between the edges of its own clock.

   * A core reset: the clear sets ``bus_lost`` on the bus side, which is cleared when the
     request crossing takes an access. The crossing takes none while it clears and none again
     before it has linked, so ``bus_lost`` is set after a take only by a core reset that the
     access may not have survived (lost in the crossing or in the register file). An access
     in ``BusWait`` with ``bus_lost`` set ends with SLVERR (read data 0) in the next cycle,
     unless its answer arrived first (an answer the core sent before its reset can still
     arrive in the cycles before the response crossing sees the reset; it then completes the
     access normally, and one that arrives after the SLVERR is dropped: no later access waits
     for an answer before the request crossing has linked again). An access offered while the
     core is held in reset waits in ``BusSend`` until the core leaves reset and the request
     crossing has linked.
   * A bus reset: the request crossing delivers a word sent before the bus reset only until
     its clear rises on the core side, and a new access only after it has linked again. While
     the clear is high the core side drops the access pending (not yet offered), offers none,
     keeps no answer, and marks an access the register file holds as ``core_orphan``: the
     register file still answers it (it is not reset by the bus), that answer is dropped, and a
     new access waits for it, so that the register file never holds two accesses and no answer
     reaches a later access. An answer already held for the response crossing is withdrawn
     while the response crossing clears (its ``src_clear_o``, within a cycle of the request
     crossing's clear; the cell takes nothing then); one that crossing took after the bus reset
     is dropped by its own clear. ``core_busy`` is reset by the core reset only.
   * Test mode (``test_mode_i``): the clear handshakes are bypassed, each side sees its own
     reset only, so a one-sided reset in scan does not answer an access in flight.

Latency
   13 bus cycles from the AR handshake to RVALID for a read that does not stall (two
   synchronizer stages, measured in simulation at 400 / 409.2 MHz), about the same for a write.

Register file (``acg_regs``)
----------------------------

Pipeline
   ``reg_req_valid_i`` loads the request register. In the next cycle the access executes,
   unless the addressed block stalls it: the block's side effects (writes, clear pulses, LO
   captures, command starts) happen in that cycle and the answer is registered; ``reg_rsp_valid_o``
   follows one cycle later. A read or write that does not stall is answered 2 cycles after
   ``reg_req_valid_i``.

Decode
   Address bits [19:12] select the block; bits [11:0] (bits [12:0] for the code block) go to
   it. Regions 0x07, 0x08, 0x0A, 0x0B, 0x0C and 0x0D are forwarded windows (below). An access is
   answered with ``error`` (SLVERR), and changes nothing, when its region is not
   listed, its address is not 32-bit aligned, it is a write with ``wstrb != 0xF``, or the block
   refuses it: an unmapped offset, a port, band, lane, profile or finger beyond the
   configuration, a write to a read-only register, a finger function that breaks the weight
   rules, or an ``MCODE_ADDR`` slot beyond ``mcode_slots``. A refused access still waits for
   its block's stall, so that no answer overtakes the effect of an earlier access.

Forwarded windows
   An aligned, full-strobe access to 0x08000..0x08FFF, 0x0A000..0x0AFFF or 0x0C000..0x0CFFF
   (and likewise 0x0B000..0x0BFFF to ``acg_lock`` and 0x07000..0x07FFF to ``acg_pwr`` on
   ``pwr_req_valid_o`` / ``pwr_req_o``, answered one cycle after its request, and
   0x0D000..0x0DFFF to ``acg_snap`` on ``snap_req_valid_o`` / ``snap_req_o``, answered two
   cycles after its request) is sent, in the
   cycle after it executes, as a one-cycle ``dma_req_valid_o`` /
   ``loop_req_valid_o`` / ``acq_req_valid_o`` with the request register as ``dma_req_o`` /
   ``loop_req_o`` / ``acq_req_o`` (the full address, unchanged; the register holds
   until the next access, which comes only after the answer). The register file then waits,
   with no timeout, for the window's one-cycle answer and returns it the next cycle (its
   ``error`` as SLVERR, read data 0 with an error). A misaligned or partial-strobe access to a
   window is refused here and not forwarded. A window access answered two cycles after its
   request pulse (the ring window) is answered to ``acg_axil_sub`` 5 cycles after
   ``reg_req_valid_i``. The windows guarantee the answer across their own resets: the ring
   window of ``acg_dma`` is reset by the core reset only and answers SLVERR while the rings are
   held in a bus-caused reset (:doc:`dma`, "Clocks, resets and crossings"); the loop window is
   on the core reset, as the register file is, and so is the acquisition window, which answers
   within 2 cycles (:doc:`acq`). An assertion checks that every forwarded access
   is answered within ``WinAnswerMax`` = 4 cycles of its request pulse, since a lost answer
   would hold the register interface until a core reset.

Quiesced (Q_STOPPED) and draining
   While ``quiesced_i`` is high (power control drains a quiesce or has accepted one: its
   ``refuse_work_o``, :doc:`pwr`), the writes that would give
   a unit work are refused with SLVERR and change nothing (no block or window sees them, no
   status bit moves): ``BAND_CTRL`` with bit 0 (enable) set, every ``CHAN_CMD``,
   ``MCODE_DATA``, ``RING_CTRL`` with bit 0 (enable) set, every ``LOOP_CMD``, ``ACQ_CTRL``
   with bit 0 (enable) set, every ``ACQ_HEAD`` write and ``SNAP_CMD`` with bit 0 (ARM) set
   (the register file decodes the window's address and data before it forwards the access; a
   refused one is not forwarded). Reads and
   all other writes (configuration, staging, interrupt status, disables) are executed as usual.
   ``idle_o`` (into the Q-Channel's idle term) is low while such a write is held here and not
   refused, for ``StartSettle`` = 8 cycles after one executes (until the unit's own busy or
   running indication has reached the Q-Channel's registered idle: 4 cycles for a band
   enable), while a channel command is busy, and while a memory-code transfer is offered to
   the lanes. The drain waits for ``idle_o`` and a write that arrives once the refusal has
   begun is refused: an accept never races a start.

Stalls
   * ``acg_regs_chan``: a staging write while ``host_cmd`` is offered and not yet taken, so the
     offered command never changes. The schedulers take a command in the cycle after it is
     offered unless busy, and the register rules allow one command at a time, so this lasts
     one or two cycles; longer only when the lane's arbiter has a handover command of the
     acquisition unit in flight, which the host command then waits for (a START's length at
     most: 3 cycles plus the channel RAM's LFSR seek, about 2,050 cycles for the longest
     code).
   * ``acg_regs_code``: every profile write for one cycle, in which its legality is computed and
     registered (a 64:1 selection of the current finger function, the merge, a 16-weight
     count); an ``MCODE_DATA`` write while the previous memory-code transfer has not been
     taken by the lanes.

Interrupts (``acg_regs_irq``)
   ``IRQ_RAW`` holds every event since it was last cleared; ``IRQ_STATUS`` reads
   ``IRQ_RAW & IRQ_ENABLE``, and writing ones to ``IRQ_STATUS`` clears those bits of
   ``IRQ_RAW``; an event in the same cycle sets the bit anyway. The four outputs are registered:
   ``irq_error_o = |STATUS[7:0]``, ``irq_ring_o = |STATUS[15:8]``, ``irq_job_done_o =
   STATUS[16]``, ``irq_lock_o = STATUS[24]``, one cycle after the status. Only bits 0..6, 8..10,
   16 and 24 exist; ``IRQ_ENABLE`` keeps only those. Event sources:

   .. list-table::
      :header-rows: 1

      * - bit
        - source
      * - 0
        - rising edge of ``fe_stat_i[p].fifo_overflow`` of any port (registered, one cycle)
      * - 1, 2
        - OR of the schedulers' ``evt_overrun_i`` / ``evt_cfg_error_i``
      * - 4
        - OR of ``band_evt_i[b].cfg_refused``
      * - 3
        - ``evt_dma_error_i`` (a ring stopped on an AXI error)
      * - 5
        - ``evt_acq_error_i`` (``acg_acq`` ``evt_error_o``: the job queue stopped on a read
          error)
      * - 6
        - ``evt_snap_error_i`` (``acg_snap`` ``evt_error_o``: a snapshot ended on an overrun
          or a band stop, or was refused)
      * - 8, 9, 10
        - ``evt_ring_i[0..2]`` (epoch, correlation-map, snapshot ring threshold events)
      * - 24
        - ``evt_lock_i`` (``acg_lock`` ``evt_lock_o``: a lock change, :doc:`lock`,
          "Lock-change interrupt")
      * - 16
        - ``evt_job_done_i`` (``acg_acq`` ``evt_job_done_o``: a job-done record sent)

Front-end ports (``acg_regs_fe``)
   ``FE_CFG`` (24 bits, reset 0x80) is ``fe_cfg_o[p]`` bit for bit. ``FE_STATUS`` reads
   running, FIFO overflow, captured and capture lost from ``fe_stat_i[p]`` and the histogram
   hold from its own register; a write with bit 1 set gives a one-cycle
   ``fe_clr_o[p].clr_fifo_overflow`` and a write with bit 2 or bit 3 set a one-cycle
   ``clr_captured`` (which clears both capture bits in the front end); bit 4 is the
   ``hist_hold`` level. Counts, ``HIST_SEQ`` and ``HIST_I/Q[k]`` read ``fe_stat_i[p]``.
   ``TIME_CAPTURE`` and ``START_TAG`` each have their own holding register: reading ``_LO``
   stores bits [47:32] of the same value in the same cycle, and ``_HI`` returns the holding
   register (0 after reset).

Bands (``acg_regs_band``)
   ``BAND_CTRL`` (enable, source port) is ``band_ctrl_o[b]``, a level: the front end acts on the
   enable's edges. ``BAND_STATUS`` bit 0 is ``band_evt_i[b].running``; bits 1, 2 and 3 are
   sticky here, set by ``cfg_refused``, ``overflow_stop`` and a stop of cause
   ``BandStopPortReset`` (``stop``) and cleared by
   writing one (an event in the same cycle wins). ``WR_IDX`` reads LO then HI through a holding register per band.

Channel commands (``acg_regs_chan``)
   Staging: 16 words (``STG_CFG0..7``, ``STG_START0..4``, ``STG_SHADOW0..2``), reserved bits
   masked at the write, reset 0, mapped onto ``chan_cfg_t``, ``chan_start_t`` and
   ``chan_shadow_t`` as :doc:`../registers` lists. ``CHAN_CMD_STATUS``:

   .. list-table::
      :header-rows: 1

      * - event
        - busy
        - refused
        - done
      * - CHAN_CMD accepted (not busy, operation 1..4, channel below ``num_channels``)
        - 1
        - 0
        - 0
      * - CHAN_CMD refused by those rules
        - unchanged
        - 1
        - 0
      * - the scheduler's ``host_cmd_done_i``
        - 0
        - 0
        - 1
      * - the scheduler's ``host_cmd_refused_i``
        - 0
        - 1
        - 0

   A write while busy therefore shows refused with busy still set, and the running command's
   answer overwrites both bits when it comes. An accepted command is offered as
   ``{op, channel, staging}`` on ``host_cmd_valid_o[channel mod num_lanes]`` (one-hot), from
   the cycle after the write until the scheduler takes it; the scheduler registers it, so the
   host may stage the next command while this one runs. In ``acg_top`` the command reaches the
   scheduler through that lane's ``acg_sched_cmd_arb`` (:doc:`sched`), which offers a waiting
   host command before a handover command of the acquisition unit and routes the answers back,
   so the pulses here answer only host commands; operation 5 (``ChanCmdHandover``) is not a
   host operation and is refused here as unknown. A READ's ``readback_i`` is stored with
   its done pulse and read as ``READBACK[0..9]``. ``CHAN_STATE[w]`` packs channels ``8w`` ..
   ``8w+7`` (channel ``c`` is local channel ``c / num_lanes`` of lane ``c mod num_lanes``), four
   bits each. A read of ``CHAN_CMD`` returns 0.

Finger profiles and memory codes (``acg_regs_code``)
   The profile table is ``num_profiles x num_fingers`` finger functions in flops, reset to 0,
   driven to the lanes as ``profiles_o``. A write replaces its half (taps 0..9 from ``LO``
   bits [29:0], taps 10..15 from ``HI`` bits [17:0]; other bits ignored) and is refused when
   the resulting finger function has a weight code outside ``finger_weight_e`` or more than
   four nonzero weights. ``MCODE_ADDR`` holds the word [6:0] and slot [12:8]; each
   ``MCODE_DATA`` write offers ``{slot, word, chips}`` on ``mcode_wr`` (one transfer for every
   lane's copy) and increments the word, wrapping from 127 to 0 within the slot. The write is
   answered at once; the next one waits until the transfer is taken. ``MCODE_DATA`` reads 0.
   ``mcode_loaded_o[s]`` is set by the first ``MCODE_DATA`` write to slot s and cleared only by
   reset; the schedulers refuse a START of a memory-code channel on a slot not loaded.

Performance (``acg_regs_perf``)
   ``PERF_CTRL`` bit 0 enables counting; writing bit 1 = 1 clears every counter (bit 1 reads
   0; the clear wins over a count in the same cycle). ``PERF_CYCLES``, ``LANE_BUSY[l]`` (cycles
   with ``lane_busy_i[l]``) and ``LANE_SLOTS[l]`` (``lane_slot_i[l]`` pulses, the scheduler's
   ``slot_granted_o``) are 32-bit counters that saturate at 2^32 - 1 (an overflowed measurement
   reads as such); an event is counted one cycle after it, while enabled.

Q-Channel device
----------------

The Q-Channel device (``acg_qch``) and the drain it runs are part of power control
(:doc:`pwr`); the register file takes its ``refuse_work_o`` as ``quiesced_i`` and gives it
``idle_o`` and ``work_refused_o``.

Choices where the specification is silent
-----------------------------------------

* ``IRQ_RAW`` is the latched status before the enable mask, ``IRQ_STATUS`` the masked view,
  and the write-one-to-clear of ``IRQ_STATUS`` clears the latched bits.
* Interrupt bit 0 is set by the rising edge of a port's sticky FIFO-overflow status: a new
  overflow while that status is still set raises no new event.
* ``FE_STATUS`` bits 2 and 3 clear together (``fe_clr_t`` has one capture clear).
* The 48-bit LO/HI pairs have one holding register per pair, so reads of different pairs may
  interleave.
* A CHAN_CMD write refused by the register rules sets ``refused`` (the "status error") and
  changes nothing else, also while busy.
* An ``MCODE_ADDR`` write naming a slot beyond ``mcode_slots`` is refused (SLVERR).
* The performance counters saturate rather than wrap.
* A read of a CMD register returns 0, as a WO register does.
* A forwarded window gets no timeout (the window units always answer); a misaligned or
  partial-strobe window access is refused by the register file before it reaches the window.

Assertions
----------

One access outstanding (assumed of the subordinate), one-cycle answers, known answers; one-hot
block selection, block execution and command routing; the offered command and memory-code
transfer hold until taken; answers from the command's own lane only, after it was taken
(assumed of the schedulers); clear pulses one cycle long; sticky status set by every event;
every finger function in the table legal; a profile write executed only after its check on the
same request; counters never decrease except on a clear. In ``acg_axil_sub``: no address
accepted while an access is in flight, AW with W, B and R held until taken, an answer only for
the access in flight, and the core-side flow (one pending access, no answer overwritten); for
the resets: no access taken while the core reset is seen, an access that met it answered in the
next cycle, and nothing offered, kept or left pending while the bus reset is seen; assumed of the
manager: AW, W and AR held and stable until taken. In ``acg_regs``, for the windows: one window
selected, one waited for, a one-cycle request, answers only when owed (assumed of the windows),
no local answer while a window owes one (the Q-Channel device's assertions are on :doc:`pwr`). In
``acg_regs`` also: every forwarded access answered within ``WinAnswerMax`` cycles, and no
work-starting write executed while quiesced.

Checks run
----------

Run: ``make lint-handset lint-wearable`` (Verilator ``-Wall`` and slang ``-Wextra`` on
``acg_top``), Verible format and lint on the unit's files, and ``make elab`` (Yosys: no latch,
loop or multiple driver) in both configurations. The unit's tests are written separately from
the specification (``dv/tests/top/test_top_regs*``); the forwarded windows, the new interrupt
sources and ``acg_qch`` had no test of their own when this page was written. After the
quiesce refusal, the register file's idle term and the window-answer assertion were added: the
same lint and elaboration, and the top-level tests ``top_regs*`` (20 of 20 pass in both
configurations, among them ``top_regs_qchannel_quiesced_*``, written separately for the refused
writes, and ``top_regs_reset_*``, bus reset under register traffic) and
``top_fires_qchannel_*``. No test yet covers a start racing a quiesce request or the
``wake_i`` rise of QACTIVE. Not run: formal proofs, coverage, synthesis timing.

After the acquisition window, IRQ_STATUS bits 5 and 16 and the ``ACQ_CTRL`` refusal were added:
the same lint, elaboration and format checks, and the top-level tests ``top_*_wearable`` (17 of
17) and, on the handset, ``top_regs_irq``, ``top_regs_map``, ``top_regs_windows``,
``top_regs_qchannel_quiesced``, ``top_open_loop``, ``top_reset_records``, ``top_closed_loop_4bit``
and ``top_main_scenario``, all passing, with the acquisition unit's window answered SLVERR at
the top level (the unit not yet instantiated). No test yet reaches the acquisition window,
raises bit 5 or 16, or writes ``ACQ_CTRL`` while quiesced; those come with the acquisition's
top-level tests, written separately.

With ``acg_acq`` instantiated in ``acg_top`` the window is decoded there (``0x0C000`` is
``ACQ_CTRL``; the register-map tests' unlisted-region address moved to ``0x0D000``). Run on
that version: ``make lint-handset lint-wearable`` and ``make elab`` (Yosys, both
configurations), and the top-level tests ``top_*_wearable`` (17 of 17), ``top_regs_map``,
``top_regs_irq``, ``top_regs_windows``, ``top_regs_qchannel_quiesced``, ``top_open_loop`` and
``top_reset_records`` on the handset and ``top_main_scenario``, all passing.

``ACQ_HEAD`` writes were then added to the refused list (a HEAD write publishes descriptors to
an enabled queue). No test writes ``ACQ_HEAD`` while quiesced yet.

With each side on its own reset and the other side's reset taken from the request crossing's
clears (see "Resets"): ``make lint`` and ``make elab`` clean; ``top_regs_reset_wearable`` (a bus
reset, then a core reset, under register traffic) and ``top_reset_traffic_wearable`` pass.
A copy of the RTL in which the request crossing's clear never sets ``bus_lost`` fails
``top_regs_reset_wearable`` (a core reset one bus cycle into a read of ``IRQ_ENABLE``: no answer
within 20 us). No test yet asserts a one-sided reset between the other clock's edges and checks
the outputs at the consumer's edges (written separately). Not run: the handset ``top_regs_*``
tests, formal proofs.
