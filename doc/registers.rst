Register map
============

The AXI4-Lite subordinate decodes a 1 MiB window (20 address bits). All registers are 32 bits
wide at 32-bit aligned byte offsets. Only whole-word accesses (``WSTRB = 0xF``) are accepted; an
access with a partial strobe, to an unmapped offset, or to an offset this configuration does not
have (a port, band, lane or ring beyond its count) returns SLVERR and changes nothing. A read of
a reserved bit returns 0. Access types: RO read only (writes return SLVERR), RW, W1C (write one
to clear), WO (reads return 0), CMD (a write starts an action).

Reset values are given after the name; fields not listed are reserved.

Register description
   The map is also kept as one machine-readable description in SystemRDL,
   ``rtl/regs/acg_regs.rdl``: every register, field, reset value, access type and field
   encoding of this page and of the unit pages' windows, for every configuration (its
   parameters are the configuration's counts). ``make regs`` generates from it the C header
   ``sw/include/acg_regs.h`` and the encodings ``sw/include/acg_regs_enums.h``, the register
   reference ``doc/registers_reference.md`` (main configuration), IP-XACT per configuration in
   ``rtl/regs/ipxact/`` and the testbench's map ``dv/ral/acg_regs_map.py``; ``make lint``
   fails when a committed generated file differs from the description. The RTL decode is hand
   written; ``top_regs_rdl_*`` checks it against the description register by register. Where
   this page leaves a behaviour open the description states the RTL's (bits of channels beyond
   the configuration, the upper bits of ``ACQ_BASE_HI``); those points are listed in
   :doc:`known_issues`.

A 48-bit value is read as LO then HI: reading LO captures HI into a holding register that the
HI read returns, so the pair is coherent.

Regions
-------

Address bits [19:12] select a 4 KiB region; a region not listed here answers SLVERR.

.. list-table::
   :header-rows: 1

   * - region
     - contents
     - decoded by
   * - 0x00000
     - identification, configuration, interrupts
     - register file
   * - 0x01000
     - front-end ports
     - register file
   * - 0x02000
     - bands
     - register file
   * - 0x03000
     - channel commands
     - register file
   * - 0x04000
     - finger profiles
     - register file
   * - 0x05000
     - memory codes
     - register file
   * - 0x06000
     - scheduler and performance
     - register file
   * - 0x07000
     - power control: Q-Channel drain, clock-gate enables, gated-cycle counters
     - power control (forwarded unchanged; :doc:`units/pwr`)
   * - 0x08000
     - DMA ring registers
     - results DMA (forwarded unchanged)
   * - 0x0A000
     - loop parameters, aiding, override, loop state
     - tracking-loop engine (forwarded unchanged)
   * - 0x0B000
     - lock, C/N0 and bit-sync parameters, per-channel lock status, lock-change interrupt
     - lock unit (forwarded unchanged; :doc:`units/lock`)
   * - 0x0C000
     - acquisition job queue, handover pool and templates, counters
     - acquisition unit (forwarded unchanged)
   * - 0x0D000
     - snapshot capture: window, start, status
     - snapshot unit (forwarded unchanged; :doc:`units/snap`)

The register file refuses a misaligned or partial-strobe access to a forwarded window itself;
every other access to a window is answered by the unit that decodes it, with the same rules
(unmapped offsets and writes to read-only registers return SLVERR). Every forwarded access is
answered, also across a reset of the unit behind the window: the DMA ring registers answer
SLVERR, changing nothing, while the rings are held in the reset that a bus reset gives them.

Quiesced
   While the Q-Channel has accepted a quiesce (Q_STOPPED, until Q_EXIT completes;
   :doc:`integration`, "Q-Channel"), the writes that would give a unit work return SLVERR and
   change nothing (no status bit, not even CHAN_CMD_STATUS or LOOP_CMD_STATUS, moves):
   ``BAND_CTRL`` with [0] = 1, every ``CHAN_CMD``, ``MCODE_DATA``, ``RING_CTRL`` with [0] = 1,
   every ``LOOP_CMD``, ``ACQ_CTRL`` with [0] = 1, every ``ACQ_HEAD`` write (it publishes
   descriptors) and ``SNAP_CMD`` with [0] = 1. Reads and all other writes, disables included, are executed.
   The same writes are refused in the same way while a quiesce drains (``PWR_STATUS.state``
   1 to 3, :doc:`units/pwr`); after a deny they are executed again.

Identification and interrupts (0x00000)
---------------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x00000
     - ID = 0x41434730
     - RO
     - ASCII "ACG0"
   * - 0x00004
     - VERSION = 0x00010000
     - RO
     - [31:16] major, [15:0] minor
   * - 0x00008
     - CFG0
     - RO
     - [7:0] num_ports, [15:8] num_bands, [23:16] num_lanes, [31:24] num_fingers
   * - 0x0000C
     - CFG1
     - RO
     - [15:0] num_channels, [23:16] lane_samples, [31:24] sbuf_comp_bits
   * - 0x00010
     - CFG2
     - RO
     - [7:0] log2(sbuf_words), [15:8] mcode_slots, [23:16] num_profiles,
       [31:24] port_sample_bits
   * - 0x00040
     - IRQ_STATUS = 0
     - W1C
     - [0] front-end error (FIFO overflow on any port), [1] channel overrun, [2] channel
       configuration error, [3] DMA error, [4] band configuration refused, [5] acquisition
       queue stopped on a read error, [6] snapshot error (overrun, band stop or refusal),
       [8] epoch ring
       threshold, [9] correlation-map ring threshold, [10] snapshot ring threshold,
       [16] job done, [24] lock change
   * - 0x00044
     - IRQ_ENABLE = 0
     - RW
     - same bits as IRQ_STATUS
   * - 0x00048
     - IRQ_RAW
     - RO
     - IRQ_STATUS before enabling

Event sources: bits 0 and 4 the front end and bands, bits 1 and 2 the channel schedulers, bit 5
the acquisition job queue, bit 6 the snapshot unit, bit 3 and bits 8..10 the results DMA (a ring stopped on an AXI error
or a read burst answered with an error; a ring's threshold or coalescing event), bit 16 the
acquisition job queue, bit 24 the lock unit.

Interrupt outputs: ``irq_error_o`` = OR of enabled bits [7:0], ``irq_ring_o`` = OR of enabled
bits [15:8], ``irq_job_done_o`` = enabled bit 16, ``irq_lock_o`` = enabled bit 24. Each status
bit is set by a one-cycle event in its unit and stays set until cleared; a set and a clear in
the same cycle leave it set.

Front-end ports (0x01000 + 0x100 * p)
-------------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - +0x00
     - FE_CFG = 0x00000080
     - RW
     - [0] format (0 = 2-bit, 1 = 4-bit), [3:1] decimation code (``decim_e``), [7:4] output
       shift (8 = unity gain), [11:8] blanking threshold (0 = off), [19:12] blanking window,
       [23:20] histogram window n (2^(8+n) samples, n <= 12)
   * - +0x04
     - FE_STATUS = 0
     - RO / W1C
     - [0] running (RO), [1] FIFO overflow (W1C), [2] time captured (W1C), [3] time capture
       lost (W1C), [4] histogram hold (RW)
   * - +0x08
     - BLANK_COUNT
     - RO
     - blanked samples since the band start, saturating
   * - +0x0C
     - DROP_COUNT
     - RO
     - words dropped on FIFO overflow since reset, saturating
   * - +0x10, +0x14
     - TIME_CAPTURE_LO, _HI
     - RO
     - captured port count (48 bits)
   * - +0x18, +0x1C
     - START_TAG_LO, _HI
     - RO
     - port count of band sample 0 (48 bits)
   * - +0x20
     - HIST_SEQ
     - RO
     - completed-window sequence number
   * - +0x40 + 4k
     - HIST_I[k], k = 0..15
     - RO
     - I count of bin k in the readable bank
   * - +0x80 + 4k
     - HIST_Q[k], k = 0..15
     - RO
     - Q count of bin k

FE_CFG resets to 2-bit format, no decimation, unity gain, blanking off and a 256-sample
histogram window. A histogram window code above 12 is refused at the band enable like the other
configuration errors.

Bands (0x02000 + 0x40 * b)
--------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - +0x00
     - BAND_CTRL = 0
     - RW
     - [0] enable, [5:4] source port. Writing enable 0 -> 1 checks the configuration (see
       :doc:`architecture`, port-to-band mapping) and starts the band or refuses; writing 1 ->
       0 stops it; rewriting while running changes nothing.
   * - +0x04
     - BAND_STATUS = 0
     - RO / W1C
     - [0] running (RO), [1] configuration refused (W1C), [2] stopped by FIFO overflow (W1C),
       [3] stopped by a reset of its port (W1C), [4] stopped by a quiesce (W1C;
       :doc:`units/pwr`)
   * - +0x08, +0x0C
     - WR_IDX_LO, _HI
     - RO
     - write index, samples (48 bits)

Channel commands (0x03000)
--------------------------

Channels are programmed indirectly: the host fills the staging registers, then writes a
command naming the channel. One command runs at a time; CHAN_CMD_STATUS.busy is set from the
command write until the command has taken effect in the channel state RAM.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x03000
     - CHAN_CMD
     - CMD
     - [7:0] channel, [11:8] operation: 1 START (configuration, start values and staging shadow
       into the channel, then run), 2 STOP (the channel stops at its current slot end and
       becomes idle; its open epoch is not emitted), 3 SHADOW (staging shadow into the host
       shadow, pending for the next boundary), 4 READ (status and context snapshot into the
       readback registers). A write while busy, an unknown operation, a channel beyond
       num_channels, START on a channel that is not idle, overrun or in configuration error, or
       SHADOW on a channel that is not running or starting, is refused: status error, nothing
       changes.
   * - 0x03004
     - CHAN_CMD_STATUS = 0
     - RO
     - [0] busy, [1] last command refused, [2] last command done
   * - 0x03010 + 4k
     - STG_CFG[k], k = 0..7
     - RW
     - staging ``chan_cfg_t``: CFG0 [13:0] code_len, [17:14] lfsr_a_len, [21:18] lfsr_b_len,
       [22] boc_en, [23] loop_closed, [31:24] epoch_periods; CFG1 [13:0] lfsr_a_taps,
       [27:14] lfsr_a_init; CFG2 [13:0] lfsr_b_taps, [27:14] lfsr_b_init; CFG3 [13:0]
       lfsr_a_short, [21:14] sec_len, [22] band, [23] code_src, [28:24] mcode_slot;
       CFG4..CFG7 sec_code[31:0] .. sec_code[127:96]
   * - 0x03040 + 4k
     - STG_START[k], k = 0..4
     - RW
     - staging ``chan_start_t``: START0 start_idx[31:0]; START1 [15:0] start_idx[47:32];
       START2 [13:0] code_chip, [20:14] sec_idx, [28:21] period_idx; START3 code_frac;
       START4 carr_phase
   * - 0x03060 + 4k
     - STG_SHADOW[k], k = 0..2
     - RW
     - staging ``chan_shadow_t``: SHADOW0 code_rate; SHADOW1 carr_rate; SHADOW2 [2:0] profile,
       [5:4] tap_spacing
   * - 0x03080 + 4k
     - READBACK[k], k = 0..9
     - RO
     - after READ: RB0 [2:0] state (``chan_state_e``), RB1 epoch index of the open epoch,
       RB2/RB3 next read index [31:0] / [47:32], RB4 [13:0] code chip, RB5 code fraction,
       RB6 carrier phase, RB7 code rate, RB8 carrier rate, RB9 late-update count
   * - 0x03100 + 4w
     - CHAN_STATE[w]
     - RO
     - state of channels 8w .. 8w+7, four bits each (``chan_state_e``: 0 idle, 1 starting,
       2 running, 3 overrun, 4 configuration error, 5 quiesced), channel 8w in [3:0]

Finger profiles (0x04000)
-------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x04000 + 0x40 p + 8 f
     - PROFILE_LO[p][f] = 0
     - RW
     - weights of taps 0..9 of finger f of profile p, 3 bits each, tap j in [3j+2:3j]
   * - 0x04004 + 0x40 p + 8 f
     - PROFILE_HI[p][f] = 0
     - RW
     - weights of taps 10..15, tap j in [3(j-10)+2:3(j-10)]

A weight code outside ``finger_weight_e`` or a finger with more than four nonzero weights is
refused on write (SLVERR). Profile changes take effect at once for every channel using the
profile: change a profile no running channel uses, then move channels to it by SHADOW
commits.

Memory codes (0x05000)
----------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x05000
     - MCODE_ADDR = 0
     - RW
     - [6:0] word (32 chips each), [12:8] slot
   * - 0x05004
     - MCODE_DATA
     - WO
     - 32 chips (bit i = chip 32 word + i, 1 = minus) into every lane's copy; MCODE_ADDR.word
       then increments (wrapping within the slot)

Scheduler and performance (0x06000)
-----------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x06000
     - PERF_CTRL = 0
     - RW
     - [0] counting enable; writing [1] = 1 clears every counter
   * - 0x06004
     - PERF_CYCLES
     - RO
     - core cycles counted
   * - 0x06010 + 4 l
     - LANE_BUSY[l]
     - RO
     - cycles lane l had a channel in its arithmetic stages
   * - 0x06020 + 4 l
     - LANE_SLOTS[l]
     - RO
     - slots granted on lane l
   * - 0x06030 + 4 l
     - LANE_LOAD[l]
     - RO
     - cycles lane l was busy in the last completed window of 65,536 core cycles (0 .. 65,536;
       load in % = value / 655.36); measured from reset, independent of PERF_CTRL

Power control (0x07000)
-----------------------

Decoded by power control (:doc:`units/pwr`), forwarded unchanged by the register file; the
answer comes one core cycle after the access reaches the unit. Offsets not listed, and lanes
beyond ``num_lanes``, answer SLVERR; a write to an RO register answers SLVERR and changes
nothing. Counters are read LO then HI as every 48-bit pair.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x07000
     - PWR_CTRL = 0
     - WO
     - writing [0] = 1 clears every gated-cycle counter and PWR_CYCLES (the clear wins over a
       count in the same cycle); other bits ignored
   * - 0x07004
     - PWR_STATUS = state from the QREQn level at reset (0 high, 4 low); bits [13:8] live
     - RO / W1C
     - [2:0] state (0 run, 1 drain, 2 flush, 3 stop, 4 stopped, 5 denied; RO), [3] draining
       (state 1 to 3, RO), [5:4] deny reason of the last denied request (0 none, 1 ring
       stopped on an error, 2 a running ring with no free slot while a record is offered at its
       input, 3 drain limit; RO, 0 after an accept), [8] acquisition drained, [9] lanes parked,
       [10] lock unit and loop engine idle, [11] DMA drained, [12] DMA drain blocked, [13]
       snapshot unit idle (RO, live terms), [16] a request was accepted, [17] a request was
       denied (W1C, sticky)
   * - 0x07008
     - PWR_DRAIN_LIMIT = 0x0009C000
     - RW
     - drain bound in core cycles (32 bits), taken at each request
   * - 0x0700C
     - PWR_DRAIN_CYCLES = 0
     - RO
     - core cycles of the last drain, from its start to its accept or deny (saturating)
   * - 0x07010
     - PWR_CG_EN = 0
     - RW
     - hardware clock gating allowed: [0] band buffer 0, [1] band buffer 1, [2] acquisition,
       [3] loop engine with the lock unit, [4] DMA core side, [8 + l] lane l (with its code
       generator and channel RAM); bits of absent bands or lanes read 0
   * - 0x07020, 0x07024
     - PWR_CYCLES_LO, _HI
     - RO
     - core cycles since the last clear (48 bits)
   * - 0x07040 + 8 l, +4
     - PWR_GATED_LO[l], _HI[l]
     - RO
     - core cycles with lane l's clock gated since the last clear (48 bits)
   * - 0x07100 + 4 w
     - PWR_QSTOP[w] = 0
     - W1C
     - bit j: channel 32 w + j was stopped by an accepted quiesce (its stop cause), w below
       ceil(num_channels / 32)

Results DMA rings (0x08000 + 0x40 * r)
--------------------------------------

Ring r = 0 epoch records, 1 correlation maps, 2 snapshots (AXI ID r). The window is decoded by
the results DMA; offsets from +0x2C to +0x3F of a ring, and rings from 3 on (0x080C0 ..
0x08FFF) apart from the read-channel error log (0x08100 .. 0x0810C, below), answer SLVERR. The
answer comes two core cycles after the access reaches the unit.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - +0x00
     - RING_BASE_LO = 0
     - RW
     - base address [31:0]; bits [11:0] must be 0 when the ring is enabled
   * - +0x04
     - RING_BASE_HI = 0
     - RW
     - base address [39:32] in [7:0]; bits [31:8] must be 0 when the ring is enabled
   * - +0x08
     - RING_CTRL = 0
     - RW
     - [0] enable (reads 1 while the ring runs), [12:8] log2 of the slot count (1..16),
       [31:16] coalescing count (a threshold event for every this many records exposed; 0
       counts as 1)
   * - +0x0C
     - RING_TIMEOUT = 0
     - RW
     - coalescing timeout in core cycles (0 = off): a threshold event also fires when the
       oldest record not yet covered by an event has waited this long since it was exposed
   * - +0x10
     - RING_WR = 0
     - RO
     - hardware write index: records written and acknowledged since the enable (modulo 2^32)
   * - +0x14
     - RING_RD = 0
     - RW
     - host read index: records the host has consumed (modulo 2^32); while the ring runs a
       write outside ``RING_WR - 2^size .. RING_WR`` answers SLVERR and changes nothing
   * - +0x18
     - RING_STATUS = 0
     - RO / W1C
     - [0] running (RO), [1] stopped on an AXI error (W1C), [2] enable refused (W1C), [3] full
       (RO, ``RING_WR - RING_RD = 2^size``)
   * - +0x1C
     - RING_ERR_ADDR_LO = 0
     - RO
     - address [31:0] of the first beat of the burst that returned the error
   * - +0x20
     - RING_ERR_ADDR_HI = 0
     - RO
     - [7:0] address [39:32] of that burst
   * - +0x24
     - RING_ERR_RESP = 0
     - RO
     - [1:0] the response (2 SLVERR, 3 DECERR), [8] an error has been logged
   * - +0x28
     - RING_DROPPED = 0
     - RO
     - records dropped, saturating at 0xFFFFFFFF; kept across enables, cleared by reset.
       Counted: an epoch record offered while the queue has no room and no slot is free; a
       record offered while the ring is stopped on an error; at the end of a run (disable or
       error stop), the records the run took and did not expose (:doc:`units/dma`, "When a
       record is dropped")

Slot sizes are fixed per ring: epoch ``4 + num_fingers/2`` beats (handset 128 bytes, wearable
96 bytes), correlation map ``1 + gc_sections * gc_taps / 4`` beats (handset 8,208 bytes,
wearable 528 bytes), snapshot 256 beats (4 KiB). Slot i of a run is at
``base + (i mod 2^size) * slot bytes``.

Enable
   Writing RING_CTRL with [0] = 1 while the ring is idle takes the base and the size and checks
   them: the base must be 4 KiB aligned with no bit set above bit 39, the size code 1..16, and
   the whole ring (``2^size`` slots) must end at or below 2^40. A ring that passes starts: RING_WR
   and RING_RD read 0 and RING_STATUS [0] reads 1 from the third core cycle after the write.
   A ring that fails is refused: RING_STATUS [2] is set, the ring stays idle, no burst and no
   error event follow (a refusal does not set IRQ_STATUS [3]). An enable while the ring is still
   draining is refused the same way.

Running
   Writing RING_CTRL with [0] = 1 changes only the coalescing count. RING_TIMEOUT takes effect
   at once. RING_RD must stay within ``RING_WR - 2^size .. RING_WR``: a write outside it answers
   SLVERR and changes nothing; RING_RD must only move forwards. The ring writes a slot only
   while ``slot index - RING_RD < 2^size``, so an unread record is never overwritten. An epoch
   record for which the ring's queue has no room waits at the input while the ring has a free
   slot for it, and is dropped (counted) only when it has none; the map and snapshot rings make
   their producers wait.

Disable
   Writing RING_CTRL with [0] = 0 stops taking records at once; bursts already issued complete,
   records not yet issued are discarded, and the ring is idle when its last write response has
   come (``idle_o`` of the unit, RING_STATUS [0] already 0); the records discarded are then added
   to RING_DROPPED.

Error stop
   The first SLVERR or DECERR of a run stops the ring as a disable does, except that RING_WR
   stays at the last record fully acknowledged before the failing burst; RING_ERR_ADDR and
   RING_ERR_RESP log the failing burst (kept until the next error replaces them), RING_STATUS
   [1] is set and IRQ_STATUS [3] is raised. Other rings are not affected. The records the run
   took and did not expose, and every record offered while RING_STATUS [1] is set and the ring
   does not run, are added to RING_DROPPED. The host clears RING_STATUS [1] and enables the
   ring again.

Read-channel error log (0x08100)
   The DMA's AXI4 read channel (the acquisition unit's descriptor and memory-code reads) has no
   ring; each read burst that returns SLVERR or DECERR on any beat is logged here and pulses
   IRQ_STATUS [3], besides reaching the reader with its response (the acquisition unit stops
   its queue, :doc:`units/acq`).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x08100
     - RD_ERR_ADDR_LO = 0
     - RO
     - address [31:0] of the first beat of the logged read burst
   * - 0x08104
     - RD_ERR_ADDR_HI = 0
     - RO
     - [7:0] address [39:32] of that burst
   * - 0x08108
     - RD_ERR_RESP = 0
     - RO / W1C
     - [1:0] its first response that was not OKAY (2 SLVERR, 3 DECERR), [8] logged (W1C). The
       first failing burst while [8] is 0 is logged; later ones leave the log as it is
   * - 0x0810C
     - RD_ERR_COUNT = 0
     - RO
     - failing read bursts since reset, saturating at 0xFFFFFFFF

Tracking-loop engine (0x0A000)
------------------------------

The window 0x0A000 .. 0x0AFFF is forwarded by ``acg_regs`` unchanged to the tracking-loop
engine, which decodes it; the registers are listed in :doc:`units/loop` ("Register window").
The channel's loop parameters are programmed indirectly: the host fills the staging registers
(0x0A010 .. 0x0A030) and writes LOOP_CMD (0x0A000) with the channel, the operation (WRITE,
READ, RESET, READ_PENDING) and for WRITE the parameter groups and the timing (now, at the
channel's next host commit, or at a given epoch: the parameters then switch at that epoch
boundary); LOOP_CMD_STATUS (0x0A004) shows busy, refused and done. LOOP_RB (0x0A040 ..
0x0A07C) holds the state read by READ, LOOP_EPOCHS (0x0A080), LOOP_UPDATES (0x0A084) and
LOOP_SWITCHES (0x0A088) count processed epochs, written loop updates and applied pending
parameter sets, and COEF (0x0A100 + 0x40 s + 4 k) holds the ten coefficients of each coefficient
set, SET_MODE (0x0A128 + 0x40 s) its mode bits (four sets per band: handset 8, wearable 4). The
general rules above apply (whole words only, SLVERR on an unmapped offset, a partial strobe or a
write to an RO register); a staging write while busy also returns SLVERR.

Acquisition (0x0C000)
---------------------

Decoded by the acquisition unit (:doc:`units/acq`); offsets in ``acg_acq_pkg``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x0C000
     - ACQ_CTRL = 0
     - RW
     - [0] enable. Writing 1 while disabled checks ACQ_BASE (4 KiB aligned, below 2^40) and
       ACQ_SIZE (1..12); a refusal sets ACQ_STATUS bit 2 and leaves the queue disabled; an
       accepted enable sets ACQ_HEAD and ACQ_TAIL to 0 and clears the cycle counters. Writing
       0 stops fetching and dispatching: fetched descriptors not yet dispatched are dropped, the
       job on the correlator completes.
   * - 0x0C004
     - ACQ_STATUS = 0x8
     - RO / W1C
     - [0] running (RO), [1] stopped on a read error (W1C), [2] enable refused (W1C), [3] idle
       (RO: no descriptor queued, no job prepared or running, no record waiting)
   * - 0x0C008, 0x0C00C
     - ACQ_BASE_LO = 0, ACQ_BASE_HI = 0
     - RW
     - descriptor ring base [31:0] ([11:0] must be 0), [39:32] in HI [7:0]
   * - 0x0C010
     - ACQ_SIZE = 0
     - RW
     - [3:0] log2 of the descriptor slots, 1..12
   * - 0x0C014
     - ACQ_HEAD = 0
     - RW
     - host write index: descriptors ``TAIL .. HEAD - 1`` are ready
   * - 0x0C018
     - ACQ_TAIL = 0
     - RO
     - descriptors fetched (copied into the unit's queue); the host may rewrite a slot once
       TAIL has passed it
   * - 0x0C01C, 0x0C020
     - ACQ_ERR_ADDR_LO, _HI
     - RO
     - address of the read request that returned an error
   * - 0x0C024
     - ACQ_ERR_RESP = 0
     - RO
     - [1:0] response (SLVERR, DECERR), [8] valid
   * - 0x0C028
     - ACQ_JOBS_DONE = 0
     - RO
     - job-done records sent, wrapping
   * - 0x0C02C
     - ACQ_JOBS_REFUSED = 0
     - RO
     - descriptors refused by the checks, wrapping
   * - 0x0C030
     - ACQ_CYC_JOB = 0
     - RO
     - job cycles of all jobs since the enable, wrapping (:doc:`units/acq`, "Throughput")
   * - 0x0C034
     - ACQ_CYC_MAC = 0
     - RO
     - correlator running cycles of all jobs since the enable, wrapping
   * - 0x0C038
     - ACQ_LAST = 0xFFFF0000
     - RO
     - last completed job: [7:0] tag, [15:8] status, [31:16] handover channel (0xFFFF none)
   * - 0x0C03C
     - ACQ_HO_LATENCY = 0
     - RO
     - core cycles from the last confirmation to the first slot grant of its channel,
       saturating
   * - 0x0C040 + 4w
     - ACQ_HO_POOL[w] = 0
     - RW
     - handover pool: bit k = channel 32w + k may be allocated by the handover (w below
       ``num_channels / 32``, at least one word)
   * - 0x0C080 + 0x20t + 4k
     - ACQ_TEMPLATE[t][k] = 0, t = 0..3, k = 0..4
     - RW
     - handover template t: T0 [7:0] epoch_periods, [8] loop_closed, [11:9] profile, [13:12]
       tap_spacing, [21:14] sec_len; T1..T4 sec_code[31:0] .. sec_code[127:96]
   * - 0x0C100
     - ACQ_CFG
     - RO
     - [7:0] gc_sections, [15:8] log2 gc_taps, [23:16] doppler_bins, [31:24] gc_codes_max

Snapshot capture (0x0D000)
--------------------------

Decoded by the snapshot unit (:doc:`units/snap`; offsets in ``acg_snap_pkg``), forwarded
unchanged by the register file; the answer comes two core cycles after the access reaches the
unit. Offsets not listed answer SLVERR, and so does a write to an RO register.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x0D000
     - SNAP_CMD
     - CMD
     - [0] ARM: start a snapshot with the values of SNAP_CFG, SNAP_LEN, SNAP_START and
       SNAP_OFFSET (SLVERR and no effect while busy); [1] ABORT: end the running snapshot
       (no effect while idle). Both bits set: SLVERR, no effect. Reads 0.
   * - 0x0D004
     - SNAP_STATUS = 0
     - RO / W1C
     - [0] busy (RO: from an accepted ARM to the end of the last record and of the last
       read burst), [1] waiting (RO: armed, no sample read yet), [2] done, [3] lost (ended
       with status 1), [4] refused (status 4 to 7), [5] band stopped (status 2), [6] aborted
       (status 3) (W1C, sticky, set when a snapshot ends), [11:8] status code of the last
       snapshot that ended (RO), [23:16] sequence number of the last ARM (RO)
   * - 0x0D008
     - SNAP_CFG = 0
     - RW
     - [0] band, [4] start mode: 0 absolute index (SNAP_START), 1 time-capture strobe of the
       band's source port plus SNAP_OFFSET
   * - 0x0D00C
     - SNAP_LEN = 0
     - RW
     - samples, a multiple of 8 from 8 (checked at the ARM)
   * - 0x0D010, 0x0D014
     - SNAP_START_LO = 0, SNAP_START_HI = 0
     - RW
     - absolute start sample index [31:0], [47:32] in HI [15:0]
   * - 0x0D018
     - SNAP_OFFSET = 0
     - RW
     - signed sample offset added to the strobe's sample index
   * - 0x0D020, 0x0D024
     - SNAP_FIRST_LO, _HI
     - RO
     - first sample index of the running or last snapshot once resolved (48 bits, LO then HI)
   * - 0x0D028
     - SNAP_DELIVERED = 0
     - RO
     - samples of the running or last snapshot written into records (cleared at the ARM)
   * - 0x0D02C
     - SNAP_INFO
     - RO
     - [15:0] samples per full record (2,032), [23:16] samples per data beat (8),
       [27:24] stored bits per component
