Acadia-GNSS architecture
========================

This page is the specification of the block: its clock domains, its units and their
boundaries, and the numeric and timing contract that the RTL and the reference model both
implement. Record and structure layouts are in :doc:`formats`, the register map in
:doc:`registers`, integration rules in :doc:`integration`. Names in ``code`` are those of
``rtl/pkg/acg_pkg.sv`` and ``rtl/include/acg/acg_types.svh``.

Signal processing follows the thesis *Design and silicon area optimization of time-domain GNSS
receiver baseband architectures* (the rearranged correlator of section 4.2.3, the correlator
finger functions of section 4.2.4 and table 9, the group correlator of section 4.4) and, for the
tracking loops, lock detectors and C/N0, the thesis *Analysis and implementation of a
Doppler-effect mitigation algorithm for GPS receivers on an FPGA using the LEON soft
processor* (chapter 3).

Block diagram
-------------

::

   rf_clk[p] domain (one per port)       core clock domain (409.2 MHz)            bus clock (400 MHz)
  +-----------------------------+      +-------------------------------------+   +----------------+
  | RF port p                   |      |                                     |   |                |
  |  unpack -> blank -> FIR/dec |      |  band writer b --> sample buffer b  |   |                |
  |  -> pack 8 --+  histogram   | FIFO |        (one per band)    |  |  |    |   |                |
  |              +  time tag    |=====>|                          |  |  |    |   |                |
  +-----------------------------+      |     lane read ports <----+  |  +--> snapshot            |
                                       |        |                    +-----> acquisition (GC)   |
                                       |   correlator lane l <-- code generator                 |
                                       |        |  ^   channel state RAM (cfg, shadow, context) |
                                       |        |  +-- channel scheduler (EDF per lane)         |
                                       |        v                                               |
                                       |   epoch outputs --> loop engine --> shadow bank        |
                                       |        |                                               |
                                       |        +--> record assembly --> ring engine ==FIFO==> AXI4 manager
                                       |   register file <==== CDC ==== AXI4-Lite subordinate   |
                                       +-------------------------------------+   +----------------+

Clock domains and crossings
---------------------------

.. list-table::
   :header-rows: 1

   * - domain
     - clock, reset
     - contents
   * - sample (one per port)
     - ``rf_clk_i[p]``, ``rf_rst_ni[p]``; up to 81.84 MHz
     - front-end conditioner of port p, its port sample counter and time capture
   * - core
     - ``clk_core_i``, ``rst_core_ni``; 409.2 MHz
     - band writers and buffers, code generators, lanes, scheduler, channel RAMs,
       acquisition, loop engine, record assembly, ring engine, register file, power control
   * - bus
     - ``clk_bus_i``, ``rst_bus_ni``; 400 MHz
     - AXI4-Lite subordinate front, AXI4 manager channels, power control's wake flop

Every crossing uses a common cell (:doc:`common_cells`):

.. list-table::
   :header-rows: 1

   * - crossing
     - cell
     - what crosses
   * - sample p -> core
     - ``acg_fifo_async`` (16 words)
     - ``fe_word_t`` sample words of port p
   * - core -> sample p
     - ``acg_cdc_bundle``
     - port configuration on band enable (quasi-static, request/acknowledge)
   * - sample p -> core
     - ``acg_cdc_bundle``
     - status snapshots: blanking count, histogram bank, time capture, start tag
   * - asynchronous -> sample p
     - ``acg_sync``
     - ``time_capture_i`` strobe (then edge detect)
   * - bus <-> core
     - ``acg_cdc_bundle`` (request and response)
     - one AXI4-Lite access at a time as ``reg_req_t`` / ``reg_rsp_t``
   * - core -> bus
     - ``acg_fifo_async``
     - DMA write commands and beats
   * - bus -> core
     - ``acg_fifo_async``
     - DMA responses (B), descriptor read data (R)
   * - asynchronous -> core
     - ``acg_sync``
     - Q-Channel ``qreq_ni``
   * - core -> bus
     - ``acg_sync``
     - the quiesced level, for the wake flop (:doc:`units/pwr`)
   * - bus -> core
     - ``acg_sync``
     - the synchronized bus reset level, a clock-gate activity term of the DMA
   * - sample p -> core, bus <-> core
     - ``acg_cdc_clear`` pair (reset report)
     - a reset of one domain, seen by the other as a flop of its own clock: a port reset in the
       front end, the DMA's bus and core resets (:doc:`units/dma`)
   * - resets
     - ``acg_rst_sync`` per domain
     - asynchronous assert, synchronous deassert; bypassed in ``test_mode_i``

Units and boundaries
--------------------

Each unit is a folder of ``rtl/``. Interfaces are valid/ready unless a latency is given.

.. list-table::
   :header-rows: 1

   * - unit (folder)
     - owns
     - interfaces
   * - front-end conditioner (``frontend``)
     - per-port filter state, histogram banks, port counters, the port FIFOs
     - RF pins; ``fe_word_t`` per port into the band writers; configuration and status to the
       register file
   * - sample buffer (``sbuf``)
     - one circular RAM per band, write pointer
     - band writer input; ``band_status_t`` broadcast; read ports ``sbuf_rd_req_t`` /
       ``sbuf_rd_rsp_t`` (one per lane, acquisition, snapshot)
   * - code generator (``codegen``)
     - memory-code RAM (one copy per lane)
     - inside the lane pipeline (fixed latency); host memory-code writes
   * - correlator lanes (``lane``)
     - lane pipeline registers
     - ``slot_grant_t`` in, ``slot_done_t`` out, a read port, the channel state RAM, the
       finger-profile table, ``epoch_out_t`` out
   * - channel state RAM (``chanram``)
     - per lane: configuration, start, shadow (host and loop) and context RAMs
     - lane port (context load and store), scheduler/host command port, loop-update port
   * - channel scheduler (``sched``)
     - per-channel run state, read pointers, deadlines
     - ``slot_grant_t`` to the lane, ``slot_done_t`` from it, ``band_status_t``, host channel
       commands, interrupts
   * - group-correlator acquisition (``acq``)
     - integration memory, peak lists
     - its read port, job queue, handover to the scheduler, correlation-map records
   * - acquisition job queue (``acq``)
     - descriptor fetch state
     - AXI read channel through the DMA manager
   * - lock, C/N0 and bit sync (``lock``)
     - per-channel detector, estimator and symbol state
     - ``epoch_out_t`` in from the lanes, ``lock_epoch_t`` (the epoch with its lock results)
       out to the loop engine, lock-change interrupt
   * - tracking-loop engine (``loop``)
     - per-channel loop-filter state
     - ``lock_epoch_t`` in, loop update to the shadow bank, record fields (loop and lock) out
   * - results DMA (``dma``)
     - ring state, the core-to-bus FIFOs
     - records in, AXI4 manager out, ring registers
   * - registers (``regs``)
     - register file, shadow staging, interrupt status
     - AXI4-Lite subordinate, configuration and status of every unit
   * - power control (``pwr``)
     - Q-Channel device and drain sequence, clock-gate enables, gated-cycle counters
     - Q-Channel pins, drain hooks of the units, clock-gate enables to ``acg_top``'s gates,
       register window 0x07000

Sample path
-----------

Unpacking
   A port carries ``port_sample_bits`` (2 or 4) bits per component. The sign is always bit
   ``B-1`` (1 = negative). Format ``RfFmt2Bit`` uses the magnitude bit ``B-2`` (lower bits
   ignored); ``RfFmt4Bit`` uses bits [2:0] and exists only on 4-bit ports. A magnitude code
   ``m`` means the level ``2m+1``: 2-bit levels are +-1, +-3; 4-bit levels +-1 ... +-15. Only
   cycles with ``rf_valid_i`` high carry a sample.

Pulse blanking
   Threshold ``thr`` (0..15, 0 = off) and window ``W`` (0..255) per port. Sample n triggers when
   ``|I| >= thr`` or ``|Q| >= thr``. Sample n is blanked (I = Q = 0) when a trigger occurred at
   some m with ``n - W <= m <= n``. Blanked samples are counted in a 32-bit saturating counter.

AGC histogram
   Per port, per component, 16 bins indexed by the raw 4-bit code ``{sign, magnitude}`` of the
   unblanked input (2-bit mode: the raw 2-bit code, bins 0..3). A window is ``2^(8+n)`` valid
   samples, ``n`` = 0..12 from the port configuration. At the end of a window the 32 counts move
   to the readable bank (unless the host holds it) and the window sequence number increments;
   the readable bank is complete and stable between two sequence numbers.

Polyphase decimating filter
   Factor ``D`` from ``decim_e``: 1, 2, 4, 5, 10, 20, 40. For ``D >= 2`` the filter has
   ``N = 4 D`` signed 10-bit taps ``h[k]`` summing to 256 (the constant table of
   ``rtl/frontend/acg_fe_coef_pkg.sv``, written by its generator, which also writes the same
   table for the reference model). With ``x[n]`` the n-th blanked level since the band stream
   started (``x[n] = 0`` for n < 0), output sample m is

   ``v[m] = sum_{k=0}^{N-1} h[k] * x[D*m + D - 1 - k]``.

   For ``D = 1``, ``v[m] = 256 * x[m]``. The stored component is
   ``y = sat(rne(v / 2^s))`` with the per-port shift ``s`` (0..15, 8 = unity gain), ``rne`` the
   round-half-to-even of the exact quotient, and ``sat`` the clamp to ``+-(2^(b-1) - 1)`` for
   ``b = sbuf_comp_bits``. I and Q are filtered identically and independently.

Packing and time tags
   Eight consecutive output samples form an ``sbuf_word_t`` (sample 0 the oldest). Each port
   counts valid input samples since its reset in a 48-bit counter. When a band starts, the
   first word carries ``sos`` and the port records the start tag: the port count of input sample
   ``x[D-1]``. Band sample k therefore has port count ``start_tag + D*k`` for its newest input.
   A synchronized rising edge of ``time_capture_i`` captures the port count (with its fixed
   synchronizer latency stated in the unit page) and sets ``captured``; a capture while
   ``captured`` is still set keeps the first value and sets ``lost``. The host clears both.

Port-to-band mapping
   Band b is fed by the port selected in its band control register. Enabling a band checks its
   source port's configuration; an unsupported decimation code, a port index beyond
   ``num_ports``, a band index beyond ``num_bands``, the 4-bit format on a 2-bit port, or a port
   already feeding the other band is refused: the enable does not happen, the band's
   ``cfg_error`` status is set, and whatever was running is untouched. Configuration written to
   a port while its band runs takes effect only at the next enable.

Crossing to the core clock
   Each port has its own asynchronous FIFO of 16 words. The core side accepts a word every core
   cycle, far faster than the 10.23 M words/s of the fastest port. If a FIFO is full when the
   port has a word (core clock stopped or held in reset), the word is not written, the port's
   sticky ``fifo_overflow`` status is set and a dropped-word counter increments, and the band
   fed by that port stops (its writer ignores the port until the band is enabled again), so
   that no time-shifted samples ever reach the buffer.

Sample buffer
-------------

Each band has a circular buffer of ``sbuf_words`` words (handset: 8,192 words = 65,536 samples;
wearable: 2,048 words = 16,384 samples). The band writer writes word j (samples 8j .. 8j+7) at
word address ``j mod sbuf_words`` and advances the absolute write index ``wr_idx`` (samples, 48
bits, never wrapping in practice) by 8. ``wr_idx`` returns to 0 at each band start.

Depth in time at the rates the handset runs: 3.2 ms at 20.46 Msps, 8.0 ms at 8.184 Msps,
16.0 ms at 4.092 Msps; the wearable holds 4.0 ms at 4.092 Msps and 8.0 ms at 2.046 Msps. The
scheduler keeps every channel within one epoch (1 ms) of the writer with lanes at most 50 %
busy (the tracking-capacity target), so a channel has at least 2.2 ms of margin before overrun
at the fastest rate; the acquisition engine and handover read samples at most one epoch old.

A read port takes ``sbuf_rd_req_t`` (absolute start index of any alignment, group count 1..256,
a tag) and returns ``num_groups`` responses ``sbuf_rd_rsp_t``, group g holding samples
``start_idx + g*L`` .. ``+L-1`` (L = ``lane_samples``; the acquisition and snapshot ports use
their own group size, stated in their unit pages), the request's tag and ``last`` on the final
one. The status of a group is decided when its samples are read from the RAM:

* ``SbufDisabled`` if the band is not running;
* ``SbufNotWritten`` if the group's last sample index is ``>= wr_idx``;
* ``SbufOverrun`` if its first sample index is ``< wr_idx - (8*sbuf_words - SbufGuardSamples)``;
* ``SbufOk`` otherwise, and only then are the samples meaningful (else they read as zero).

A read port never stalls the writer, and readers never stall each other beyond the bandwidth
their unit page states (a lane port sustains one lane group per core cycle after its start-up
latency). ``abort`` ends the current burst of a port: responses of the aborted burst still in
flight keep their tag so the reader can drop them.

Code generator
--------------

Everything below is per channel and per sample n of the channel's band stream.

Code NCO
   The code phase is ``chip`` (14 bits, ``0 <= chip < code_len``) plus ``frac`` (32 bits, units
   of 2^-32 chip). The code rate ``R`` (``code_rate``, unsigned, chips per sample x 2^32) adds
   to the phase once per sample: sample n uses phase ``P(n)`` and sample n+1 uses
   ``P(n) + R``. When the chip index passes ``code_len - 1`` it wraps to ``chip - code_len``
   and a code period ends. ``R`` must not exceed ``CodeRateMax`` = 0.625 chip per sample (at
   least 1.6 samples per chip; GPS L5 and Galileo E5a at 20.46 Msps use 0.5). A lane group of 8
   samples therefore spans at most 6 distinct chips and the generator advances at most 5 chips
   per lane cycle.

Dual-LFSR Gold generator
   Two Fibonacci registers A and B of ``len`` stages (2..14), stage 1 the input, stage ``len``
   the output. One step: the feedback bit is the XOR of every stage k whose tap bit ``k-1`` is
   set; stages shift towards ``len`` and stage 1 takes the feedback. The chip value is
   ``A[len_A] XOR B[len_B]`` of the current state; the register steps once per chip. At the
   start of every code period both registers load their ``init`` values (bit k-1 = stage k).
   Register A also reloads its ``init`` after every ``lfsr_a_short`` chips counted from the
   period start when ``lfsr_a_short`` is non-zero (the GPS L5 XA short cycle, 8,190 chips).
   This covers GPS L1 C/A (10 stages; a PRN is an initial state of B), GPS L5 I5/Q5 (13 stages)
   and Galileo E5a-I/Q (14 stages), each truncated to ``code_len``.

Memory code
   ``code_src = CodeSrcMemory`` takes chip ``chip`` of memory-code slot ``mcode_slot``
   (``mcode_slots`` slots of 4,096 chips; Galileo E1-B and E1-C use 4,092). The host loads
   slots through the register file; loading a slot that a running channel uses is the host's
   error and gives undefined chips for that channel only.

Replica bit
   ``r(n) = code_chip(n) XOR boc(n) XOR sec(n)``, bit 0 meaning +1 and bit 1 meaning -1.
   ``boc(n)`` is 0 when BOC is off, else the most significant fraction bit of the code phase
   (BOC(1,1) sine phasing: + in the first half chip). ``sec(n)`` is bit ``sec_idx`` of
   ``sec_code`` when ``sec_len >= 2``, else 0; ``sec_idx`` increments at each code-period end,
   returning to 0 after ``sec_len - 1``.

Delay line and finger functions
   The replica delay line holds 16 taps: tap j at sample n is ``r(n - j*S)`` with the tap
   spacing S = ``tap_spacing + 1`` (1..4 samples); tap 0 is the most advanced (earliest)
   replica. Finger f uses the finger function of the channel's profile:
   ``F_f(n) = sum_j w_fj * (1 - 2 r(n - j*S))`` with weights ``w`` in {0, +-1, +-2}, at most four
   nonzero per finger, so ``|F| <= 8``. Plain early/prompt/late fingers have one +1 weight; the
   simple strobe is ``r[C-1] - r[C+1]``, the bipolar strobe
   ``r[C-2] - 2r[C-1] + 2r[C+1] - r[C+2]`` and the asymmetrical strobe
   ``r[C-2] - 2r[C-1] + 2r[C+2] - r[C+4]`` (table 9 of the correlator thesis, with ``C`` a
   chosen tap and ``C+k`` the tap k spacings later). At the channel start the delay line holds
   bit 0 (+1) for every sample before the start.

Correlator lane
---------------

The lane is the rearranged correlator: code wipe-off first, pre-integration (decimation), then
carrier mixing at the decimated rate.

Groups and pre-integration windows
   Within an epoch, samples are taken in lane groups of L = ``lane_samples`` consecutive samples
   counted from the epoch's first sample (or from the channel's start sample in a partial first
   epoch). The same origin divides the epoch into pre-integration windows of
   N = ``preint_samples`` consecutive samples (W = N / L lane groups; handset N = 16 over two
   lane groups, wearable N = 16 over four). An epoch of n samples has ``floor(n / N)`` full
   windows and, when ``n mod N`` is not zero, one last window of ``M = n mod N`` samples that
   the boundary cuts; the boundary sample opens the next epoch's first window. An epoch ended
   by an overrun consists of the samples before the first group whose status is not
   ``SbufOk`` and is divided the same way. Slot limits never cut a window: the lane runs a slot
   for a whole number of windows (see :doc:`units/lane`, "Slots and context prefetch").

Wipe-off and pre-integration
   For finger f and window w with samples ``n in w``:
   ``u_f(w) = sum_{n in w} F_f(n) * s(n)`` (complex, exact; at most N samples, so
   ``|u| <= N * 8 * (2^(B-1) - 1)`` with B = ``sbuf_comp_bits``: 1,920 in 12 signed bits at
   B = 5, N = 16; 384 in 10 bits at B = 3).

Carrier NCO and mixing
   The carrier phase ``theta`` (32 bits, cycles x 2^32) advances by the signed ``carr_rate``
   per sample, wrapping modulo 2^32; a 32-bit whole-cycle counter ``carr_cycles`` counts the
   wraps in the direction of the rate (accumulated carrier phase). Window w, whose first sample
   is n0 and which holds M samples (M = N but for a cut or overrun window), is mixed with the
   table value at the phase of its centre, sample ``n0 + (M - 1) / 2``:

   ``theta_c = (theta(n0) + q * carr_rate + r * floor(carr_rate / 2)) mod 2^32`` with
   ``q = floor((M - 1) / 2)`` and ``r = (M - 1) mod 2``,

   where ``theta(n0)`` is the carrier phase of sample n0, ``carr_rate`` is the signed rate in
   force in the epoch and ``floor(carr_rate / 2)`` is its arithmetic shift right by one bit
   (rounding towards minus infinity). This equals
   ``theta(n0) + floor((M - 1) * carr_rate / 2)`` modulo 2^32. The table index is
   ``k = theta_c[31:26]``, ``c = COS[k]``, ``s = SIN[k]`` with
   ``COS[k] = round(63 * cos(2 pi (k + 0.5) / 64))`` and
   ``SIN[k] = round(63 * sin(2 pi (k + 0.5) / 64))`` (round half away from zero; the half-step
   offset makes the table symmetric with no zero entry). The mixed value is
   ``m_I = u_I c + u_Q s`` and ``m_Q = u_Q c - u_I s`` (multiplication by ``exp(-j theta_c)``),
   exact (19 signed bits at B = 5, N = 16). A window of no sample (M = 0) does not exist: a
   boundary or an overrun at a window start closes no window.

Residual-carrier limit and pre-integration loss
   One phase per window costs the window's coherence on the residual carrier
   x = ``carr_rate`` / 2^32 cycles per sample (intermediate frequency plus Doppler, divided by
   the band's sample rate): the amplitude of a full window is
   ``|sin(pi N x) / (N sin(pi x))|`` of the per-sample mixing. The specification's
   residual-carrier limit is ``|x| <= 1 / (8 N)`` (``|carr_rate| <= 2^32 / (8 N)``, 2^25 at
   N = 16: 32.0 kHz at 4.092 Msps, 159.8 kHz at 20.46 Msps); within it the pre-integration loss
   is at most 0.224 dB (0.2235 dB at N = 16), and the 6-bit table adds at most 0.063 dB (its
   worst phase), 0.29 dB together. The lane does not clamp the carrier rate: above the limit it
   computes the same formulas and the loss follows the expression above.

Accumulation
   Per finger, I and Q accumulate in 32-bit signed registers, window by window in sample order:
   ``acc = sat(acc + m)`` with saturation to +-(2^31 - 1), the sum exact before the saturation;
   a saturation sets the epoch's ``acc_overflow`` flag. Each epoch starts from zero.

Epoch boundary
   An epoch ends at the first sample whose code phase starts a code period that completes
   ``epoch_periods`` periods (the period counter returns to 0). At the boundary the lane emits
   ``epoch_out_t``: accumulators, the epoch's first sample index (the measurement time tag) and
   its end index, the code and carrier NCO state at the end index, the NCO words used, the
   epoch index (0 for the first epoch after start, then +1) and flags. It then clears the
   accumulators, applies the shadow bank as the timing contract says, and continues from the
   boundary sample in the next slot. Time tags are strictly increasing per channel.

Context
   Everything the lane needs to resume a channel lives in the channel's context (see
   :doc:`formats`); because slots end only at window boundaries or epoch boundaries there is no
   pre-integration residue to save. The lane loads the next slot's context while the current slot
   runs, so consecutive slots of different channels follow each other without an idle cycle in
   the arithmetic stages, but for the pad after a cut window (:doc:`units/lane`).

Channel scheduler
-----------------

Each lane has a scheduler for its channels (channel c runs on lane ``c mod num_lanes``).

Slots
   A slot runs one channel for up to ``SlotGroupsMax`` = 4,096 lane groups from its read index,
   normally to the end of the channel's current epoch. The scheduler grants a channel when the
   samples of its current epoch are written (by the length of its last whole epoch), or when its
   slack before overwrite falls below the scheduler's urgency threshold, with ``max_groups =
   min(4096, groups fully written)``, never fewer than ``SlotGroupsMin`` = 16. The lane ends the
   slot early at an epoch boundary (a forced context switch), on an overrun, or when
   ``max_groups`` are done; ``slot_done_t`` tells the scheduler the next read index. A channel
   has at most one slot in flight.

Earliest deadline first
   Among the channels waiting for a slot the scheduler grants the one whose epoch deadline (the
   time its current epoch's samples are written) is earliest, once it is due; times of both
   bands are in core-clock time, each band's sample count converted with that band's own
   measured sample period, so ports on different clocks compare correctly. Ties go to the lower
   channel index (:doc:`units/sched`).

Overrun and errors
   A group returned as ``SbufOverrun`` stops the channel: it emits its partial epoch with the
   ``overrun`` flag, enters ``ChanOverrun`` and raises the error interrupt. It is never fed stale
   samples. A channel never continues on another sample stream either: when its band stops
   (BAND_CTRL disable, or the hardware stop on a port FIFO overflow) or starts again (``wr_idx``
   restarts at 0), every channel of that band that has read its stream (``ChanRunning``), and every
   channel started on it (``ChanStarting``) when it stops, enters ``ChanOverrun`` with the overrun
   event (IRQ_STATUS bit 1): at once with no slot in flight, else at the end of its slot in flight,
   whatever that slot reports. A channel started while its band is stopped stays ``ChanStarting``
   and begins on the next run. A channel started with an illegal configuration (``code_len < 2``,
   ``epoch_periods = 0``, ``code_rate > CodeRateMax``, a memory-code slot beyond ``mcode_slots`` or
   not loaded since reset (no ``MCODE_DATA`` write to it yet), an LFSR length outside 2..14, a band
   beyond ``num_bands`` or a profile beyond ``num_profiles``) enters ``ChanCfgError`` and never
   runs. ``loop_closed`` is a legal setting (see the timing contract).

Timing contract
---------------

Boundaries are counted per channel: boundary ``B_e`` opens epoch e. The contract is stated in
epochs, never in cycles, so the model needs no knowledge of lane scheduling.

Loop updates
   The update the loop engine computes from epoch e (emitted at ``B_{e+1}``) carries e and takes
   effect at ``B_{e+2}``. For a channel with ``loop_closed`` set, the scheduler does not start
   epoch e+2 until the update from epoch e is in the loop shadow, so an update is never late in
   normal operation. If the channel's weighted slack falls below one slot of its band while it
   waits, it proceeds with the NCO words it has, sets ``late_update`` in epoch e+2's record and
   counts it; the late update is then discarded when it arrives (never applied at another
   boundary). The loop shadow holds two entries per channel, selected by bit 0 of the target
   epoch (the update for ``B_{e+3}`` may arrive before ``B_{e+2}`` is opened), and at ``B_k``
   the lane applies only an entry whose target epoch is k.

Host shadow commits
   A host commit copies the staging shadow into the channel's host shadow and marks it pending.
   At each boundary the lane samples the pending mark in the one cycle it reads the shadow
   entry; a pending commit applies at that boundary (all four fields together, flag
   ``shadow_host``), overriding a loop update for the same boundary. A commit that lands in the
   same cycle as that read, or later, applies at the following boundary. A commit on a channel
   that is stopped applies at its start; the start's opening of epoch 0 counts as boundary
   ``B_0`` here, so ``B_1`` then applies no loop update (no update can target epoch 1 anyway).
   The boundary after the one where a commit applied applies no loop update: the update for it was computed from the epoch before the commit, on
   the old words (it is stale; the channel runs on with the committed words, without the
   ``shadow_loop`` or ``late_update`` flag). The loop engine re-bases at the epoch that ran with
   the committed words, and its update from that epoch is the first one applied after the
   commit (:doc:`units/loop`, "Stale updates").

Start
   A channel starts from ``chan_start_t``: NCO phases at ``start_idx``, which must lie within
   the buffer (else overrun at once); its first epoch runs from ``start_idx`` to the first
   boundary and is flagged ``partial`` unless ``start_idx`` is itself a boundary (code phase
   zero and period index zero).

Run generation
   Every accepted START of a channel (from the host or from the acquisition handover)
   increments the channel's 4-bit run generation (``chan_gen_t``). The lane copies it into every
   ``epoch_out_t``, the loop engine into every ``loop_upd_t`` and the epoch record; the channel
   state RAM stores a loop update only when its generation equals the channel's current one, so
   an update computed from an earlier run, which may arrive after a new START, is dropped and
   never applied.

Acquisition
-----------

The group-correlator acquisition unit (:doc:`units/acq`) reads a band buffer through its
acquisition read port at an absolute sample index, runs the jobs of a descriptor ring in
system memory (fetched through the AXI4 manager's read channel), writes correlation maps and
job-done records to the correlation-map ring, and hands a confirmed signal over to a free
tracking channel with a ``ChanCmdHandover`` command to that channel's scheduler, computed so
that the channel starts at a code-period start and needs no long LFSR seek.

Snapshot capture
----------------

The snapshot unit (:doc:`units/snap`) copies a window of a band buffer, from an absolute sample
index or from the time-capture strobe, through the buffer's snapshot read port into the
snapshot ring, as records of 2,032 samples in signed bytes; a window the writer overtakes ends
flagged, and its lost samples are never written as samples.

Unit pages
----------

.. toctree::
   :maxdepth: 1

   units/frontend
   units/sbuf
   units/codegen
   units/lane
   units/chanram
   units/sched
   units/acq
   units/snap
   units/lock
   units/loop
   units/dma
   units/regs
   units/pwr

Memory ownership
----------------

.. list-table::
   :header-rows: 1

   * - memory
     - owner
     - accessed by
   * - band buffer (per band)
     - ``sbuf``
     - band writer (write), lane, acquisition and snapshot read ports
   * - memory-code RAM (per lane copy)
     - ``codegen``
     - lane (read), register file (write, to all copies)
   * - channel configuration, start, shadow, context RAMs (per lane)
     - ``chanram``
     - lane (context load/store, shadow read), scheduler (commands), loop engine (loop shadow)
   * - finger-profile table
     - ``regs`` (flops)
     - lanes (read)
   * - integration memory
     - ``acq``
     - post-integrator
   * - loop-filter state
     - ``loop``
     - loop engine
   * - ring state and FIFOs
     - ``dma``
     - ring engine
