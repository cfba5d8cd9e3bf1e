Snapshot capture (``acg_snap``)
===============================

The snapshot unit copies a window of consecutive samples of one band buffer into the results
DMA's snapshot ring, for acquisition in software on the host. A window starts at an absolute
band sample index or at the time-capture strobe, has a programmable length, is read through the
band buffer's snapshot read port (:doc:`sbuf`) and is written as records of whole 128-bit beats
(:doc:`../formats`, "Snapshot record"). Samples the writer overwrote before the unit read them
are never delivered as samples: the snapshot ends there, flagged in its last record, in a
register and with an interrupt. The ports are those of :doc:`../interfaces` ("Snapshot
capture"), the registers those of :doc:`../registers` ("Snapshot capture (0x0D000)").

Files (``rtl/snap/``):

.. list-table::
   :header-rows: 1

   * - file
     - function
   * - ``acg_snap_pkg.sv``
     - constants, status codes, register offsets, header and trailer layouts
   * - ``acg_snap.sv``
     - top of the unit: band selection, instances
   * - ``acg_snap_regs.sv``
     - register window 0x0D000 (decode, answers, status bits, the error event)
   * - ``acg_snap_ctrl.sv``
     - run control: arm checks, strobe resolution, past-start check, read bursts, drain
   * - ``acg_snap_div.sv``
     - serial divider of the port-count difference by the decimation factor
   * - ``acg_snap_pack.sv``
     - sample conversion, beat packing, record header and trailer, the ring output

Symbols: ``L = lane_samples`` (the read port's group, handset 8, wearable 4), ``b =
sbuf_comp_bits`` (handset 5, wearable 3), ``D`` the band's decimation factor, ``Depth = 8
sbuf_words - SbufGuardSamples`` the readable depth of the band buffer (handset 65,280 samples,
wearable 16,128), ``wr_idx`` the band's write index (:doc:`sbuf`, "Write path and write
index").

Programming model
-----------------

The host writes ``SNAP_CFG`` (band, start mode), ``SNAP_LEN`` (samples), and for the absolute
mode ``SNAP_START`` or for the strobe mode ``SNAP_OFFSET``, then writes ``SNAP_CMD`` with ARM.
The unit copies these registers at the ARM, so they may be rewritten while a snapshot runs. One
snapshot runs at a time: an ARM while the unit is busy answers SLVERR and changes nothing. Each
ARM that is answered OKAY gets the next 8-bit sequence number (``SNAP_STATUS[23:16]``, in every
record of the snapshot), also when its checks then refuse it.

Start modes
   * Absolute (``SNAP_CFG.mode = 0``): the first sample is ``n0 = SNAP_START`` (48 bits, any
     alignment).
   * Strobe (``mode = 1``): the first sample is the first band sample whose newest input was
     presented at or after the time-capture strobe, plus ``SNAP_OFFSET`` (signed 32 bits, so
     a window may begin before the strobe): ``n0 = ceil((C - T) / D) + SNAP_OFFSET``, with
     ``C`` the captured port count (``TIME_CAPTURE`` of the band's source port) and ``T`` that
     port's ``START_TAG`` (band sample k has the port count ``T + D k`` for its newest input:
     :doc:`frontend`, "Start tag and port count"; the strobe's count ``C`` is that of the first
     pin sample presented after the strobe: :doc:`frontend`, "Time capture").

The unit uses the capture that the front end holds (``FE_STATUS`` bit 2, ``captured``). A host
that wants the next strobe clears bit 2 of its port's ``FE_STATUS`` (after enabling the band)
and then arms; a capture already held when the unit looks is used as it is.

Length
   ``SNAP_LEN`` is the number of samples, a multiple of 8 from 8 to ``2^32 - 8``. The window is
   samples ``n0 .. n0 + SNAP_LEN - 1``.

Sequence of a snapshot
----------------------

#. **Arm checks** (the cycle after the ARM): the band is below ``num_bands`` and running
   (``band_status.running``), else the snapshot is refused with ``SnapRefusedBand``; the
   length is not 0 and a multiple of 8, else ``SnapRefusedLen`` (the band check first).
#. **Strobe wait** (strobe mode only). The unit waits until the band's source port holds a
   capture (``captured``) and the band's ``wr_idx`` is at least ``SnapSettleSamples`` (256):
   the start tag reaches the core with the port's status snapshots, and from 256 band samples
   on (32 words, at least 256 pin samples after the tag's own sample) the tag of the running
   stream has arrived, whatever the crossing's timing. It then takes ``C``, ``T`` and ``D`` in
   one cycle. ``C < T`` (the strobe came before the stream's band sample 0 had its newest
   input) refuses the snapshot with ``SnapRefusedBefore``. Otherwise the serial divider forms
   ``ceil((C - T) / D)`` in 50 cycles, and the offset is added; a negative result is refused
   with ``SnapRefusedBefore``. A band stop during the wait ends the snapshot with
   ``SnapBandStopped`` and an ABORT with ``SnapAborted``, both without a record.
#. **Past check.** From the ``wr_idx`` of the band the unit forms the overrun limit
   ``wr_idx - Depth`` (one cycle) and compares ``n0`` with it (the next cycle): ``n0`` below the
   limit means samples of the window are already overwritten, and the snapshot is refused at
   once with ``SnapRefusedOld``, without a record. This is the same limit the read port applies
   (:doc:`../architecture`, "Sample buffer"), taken a few cycles earlier, so it never refuses a
   window the port would still deliver. An ABORT before ``Run`` (arm check, strobe wait,
   division, past check) ends the snapshot with ``SnapAborted`` and no record.
#. **Run.** From here the snapshot writes records. The unit reads the window in bursts of at
   most ``SnapBurstGroups`` (64) groups of ``L`` samples, each burst requested only once all of
   its samples are below ``wr_idx``: a window that begins or continues in the future waits for
   the writer, one that lies in the past is read as fast as the port delivers. The read port
   holds two bursts, so the next burst is queued while one is read.
#. **End.** The snapshot ends when its last sample is written into a record (``SnapOk``), at
   the first group the read port returns as ``SbufOverrun`` (``SnapOverrun``), at the first
   group returned as ``SbufDisabled`` or ``SbufNotWritten`` or when the band stops while the
   unit waits for samples (``SnapBandStopped``), or at an ABORT (``SnapAborted``). Its last
   record then ends with a trailer whose ``last`` bit is set; the groups of bursts still in
   the read port are taken and dropped until every burst requested has returned its ``last``
   group (the port's abort is not used, so every burst ends with ``last``). Then the status
   registers take the result and the unit is idle.

Statuses (``acg_snap_pkg::snap_status_e``; ``SNAP_STATUS[11:8]`` and the trailer's bits [3:0]):

.. list-table::
   :header-rows: 1

   * - code
     - name
     - meaning
     - records
   * - 0
     - ``SnapOk``
     - every sample of the window delivered
     - all
   * - 1
     - ``SnapOverrun``
     - the writer overtook the snapshot: samples from the trailer's first-lost index on were
       not delivered
     - up to the lost sample
   * - 2
     - ``SnapBandStopped``
     - the band stopped (or restarted) before the window was read
     - up to the stop, none if it stopped before the start was resolved
   * - 3
     - ``SnapAborted``
     - ABORT written
     - up to the abort, none if before the start was resolved
   * - 4
     - ``SnapRefusedOld``
     - ``n0`` below the overrun limit at the past check
     - none
   * - 5
     - ``SnapRefusedBefore``
     - strobe mode: the strobe preceded the stream, or the offset made ``n0`` negative
     - none
   * - 6
     - ``SnapRefusedBand``
     - band not present or not running at the ARM
     - none
   * - 7
     - ``SnapRefusedLen``
     - length 0 or not a multiple of 8
     - none

``SNAP_STATUS`` keeps per class a sticky bit (done, lost, refused, band stopped, aborted) set
when the snapshot ends; ``evt_error_o`` (``IRQ_STATUS`` bit 6) pulses once for every snapshot
that ends with ``SnapOverrun``, ``SnapBandStopped`` or a refusal (codes 1, 2, 4 to 7), never
for ``SnapOk`` or ``SnapAborted``. Completion of a good snapshot reaches the host through the
snapshot ring's threshold or timeout event (``IRQ_STATUS`` bit 10, :doc:`dma`, "Interrupt
coalescing") and the done bit.

Register behaviour
------------------

The window's registers are listed in :doc:`../registers`, "Snapshot capture (0x0D000)".

* ``busy`` (``SNAP_STATUS[0]``) rises in the cycle after an ARM answered OKAY and falls when the
  snapshot's final trailer has been taken by the ring input (or, without a record, when it
  ended) and every burst requested has returned its ``last`` group; ``idle_o`` is its inverse.
  The records are exposed later, when the DMA's ``RING_WR`` passes them.
* ``waiting`` (``[1]``) is set from the ARM until the first group is taken from the read port
  or the snapshot ends.
* At the end the unit sets ``done`` and the bit of the status's class (``lost`` for
  ``SnapOverrun``, ``refused`` for codes 4 to 7, ``band stopped``, ``aborted``; none more for
  ``SnapOk``), writes the code into ``[11:8]`` and, for codes 1, 2 and 4 to 7, pulses
  ``evt_error_o``, all in the same cycle as ``busy`` falls.
* ``SNAP_FIRST`` is loaded with ``SNAP_START`` at an absolute-mode ARM, with 0 at a
  strobe-mode ARM and with ``n0`` when the strobe mode has resolved it (also when the past
  check then refuses it).
* ``SNAP_DELIVERED`` is cleared at the ARM and adds the delivered samples of each data beat as
  the beat is handed to the ring input (markers are not counted).
* ``SNAP_CMD`` with ARM is one of the writes the register file refuses while a quiesce drains
  or has been accepted (:doc:`../registers`, "Quiesced"). ``idle_o`` is low from the ARM to the
  end, so a quiesce waits for a running snapshot; a snapshot waiting for a future start or for
  a strobe keeps the block busy until it ends, so the host aborts it before a quiesce.

What is written for lost samples
--------------------------------

A sample is lost when its group comes back ``SbufOverrun`` (the writer lapped it before its row
was read; the read port then returns the group as zeros, never as old samples), or when the
snapshot ends early for another reason. The unit never writes a lost sample as a sample value:

* The record in which the snapshot ends keeps the length its header announced. Its data beats
  hold the delivered samples up to the first lost one; every later sample position of that
  record, up to the announced length, holds the marker ``I = Q = -128`` (bytes 0x80, 0x80). The
  stored samples never take that value (they lie within ``+-(2^(b-1) - 1)``, at most 15), so a
  marker cannot be mistaken for a sample.
* The trailer follows at its announced place with the status, ``last`` set, the number of
  samples delivered in the record, and the first lost sample index (``n_first + delivered``).
* No record follows. A snapshot that ends early (any status but ``SnapOk``) exactly at a
  record boundary, or in ``Run`` before its first sample, ends with a record whose header
  announces 0 samples: header and trailer only.

So software finds every trailer at beat ``1 + announced / 8`` of its slot, and every sample
that is not a marker, in every record of the snapshot, is the stored sample of its index.

Record framing and packing
--------------------------

A snapshot of ``N`` samples is written as ``ceil(N / 2032)`` records (at least one); record
``r`` announces ``min(2032, N - 2032 r)`` samples, from index ``n0 + 2032 r``. A full record is
one header beat, 254 data beats of 8 samples and one trailer beat: 256 beats, exactly one 4 KiB
slot of the snapshot ring (:doc:`../formats`, "Rings and ring indices"). Data beat ``j`` of
record ``r`` holds samples ``n0 + 2032 r + 8 j .. + 7``, sample ``k`` of the beat at bits
``[16k +: 16]``: I in the low byte, Q in the high byte, each the stored component sign-extended
to a signed byte. In memory (little-endian) a record's data is the interleaved signed bytes
``I0 Q0 I1 Q1 ...``. Field layouts of the header and trailer: :doc:`../formats`, "Snapshot
record".

The header of a record is formed when the first group of the record is at the packer's input,
announcing ``min(2032, samples left)``; when the snapshot has ended, or that group is not
``SbufOk`` (the snapshot ends there), it announces 0. The trailer is formed when the record's
last data beat has left. Both take one output cycle in which no group is taken.

The ring's input (``snap_valid_o``/``snap_ready_i``, ``rec_beat_t`` with ``last`` on the
trailer) back-pressures the unit when the ring's queue has no room, whether or not the ring
runs; the ring discards the records offered while it is disabled and counts those offered while
it is stopped on an error (:doc:`dma`, "When a record is dropped"). The host enables the ring
before arming and sizes it for the snapshot, or frees slots while it runs.

Microarchitecture
-----------------

``acg_snap_ctrl``
   A state register (``Idle``, ``Arm``, ``Strobe``, ``Sub``, ``Divide``, ``Offset``,
   ``Limit``, ``Check``, ``Run``, ``Drain``) and the burst issue. In ``Run`` the issue keeps the
   next index ``next_idx`` (48 bits) and the groups left to request (32 bits); a burst is
   ``min(groups left, 64)`` groups. Each cycle registers ``avail = wr_idx - next_idx`` (a 50-bit
   signed subtract, negative while the next sample is in the future); the next cycle compares it
   with the burst's sample count (``groups x L``, a shift). A request is registered and held until
   the port takes it; ``next_idx`` advances by the burst's samples when the request is registered,
   and the compare waits one cycle for ``avail`` to be recomputed, so a burst is never requested on
   a stale difference. Outstanding bursts (requested, ``last`` not yet taken) are counted: at most
   three, two held by the port and one whose last group waits in the port's output buffer.

``acg_snap_div``
   Restoring division of a 48-bit dividend by the 6-bit factor ``D`` (1 to 40), one quotient
   bit per cycle from the top (a 7-bit compare and subtract), 48 cycles, then the rounding up
   (``+1`` when the remainder is not zero, a 48-bit increment) in one more; the result is
   valid 50 cycles after the start, once per strobe snapshot.

``acg_snap_pack``
   Takes one group per cycle from the selected band's read port while it forms data beats:
   handset one group per beat, wearable two. The sample conversion is wiring (sign extension);
   the beat register, the record state (``Header``, ``Data``, ``Fill``, ``Trailer``,
   ``Done``), the record's first index (a 48-bit add of 2032 per record), the record's data
   beats left (8 bits) and the snapshot's samples left (32 bits) are registered. ``Fill`` writes
   marker beats up to the announced length after an end. The output is a registered stream
   (``acg_stream_reg``), so ``snap_valid_o`` and the beat come from flops.

``acg_snap_regs``
   The window's request is registered; the answer pulses two cycles after the request, as the
   DMA window's. Sticky bits take a set and a clear in the same cycle as set.

Throughput and when the snapshot falls behind
---------------------------------------------

The writer of a band puts at most one word of 8 samples into the buffer per 40 core cycles
(81.84 Msps, ``D = 1``), 0.2 samples per core cycle.

* Read port: the snapshot port owns one slot of each bank every eight cycles (64 samples per
  eight cycles, less at most one slot in 40 taken by the writer), and its extractor returns one
  group of ``L`` samples per cycle: 8 samples per cycle on the handset, 4 on the wearable.
* Unit: one group per cycle into the packer; one beat per cycle out (handset), one per two
  cycles (wearable); 254 data beats in 256 output cycles per record.
* Ring: 8 samples per data beat plus 2 beats per 2,032 samples: at 81.84 Msps the snapshot
  needs 10.31 M beats/s, one beat per 39.7 core cycles, about 2.7 % of the write issue's 16 beats
  per 17 core cycles (:doc:`dma`, "Latency and throughput").

So the unit keeps up with the band's writer at the highest channel rate with a margin of about
40 (handset) and 20 (wearable) on its own path, and a window in the past is caught up at the
port's rate less the writer's. While the window runs live, the unit trails the writer by at
most one burst (512 samples handset, 256 wearable) plus the port's latency.

The snapshot falls behind only when its ring input is held: the snapshot ring is full (the host
has not freed slots) or memory accepts the ring's bursts at less than 10.31 M beats/s. The unit
and the read port then hold at most two bursts; the writer overtakes the snapshot once the input
has been held for the buffer's depth less the unit's lag: at 81.84 Msps about 0.79 ms
(handset) and 0.19 ms (wearable), at 4.092 Msps about 15.8 ms and 3.9 ms. The snapshot then
ends with ``SnapOverrun`` as stated above.

Latency
-------

* Register access: the answer two cycles after the request reaches the unit; an accepted ARM
  acts at the end of the second cycle.
* ARM to the first burst request, absolute mode, samples already written: the request is
  valid 6 core cycles after the ARM's pulse (arm checks, limit, past check, first difference,
  compare, request register).
* Strobe mode: from the cycle the unit sees ``captured`` and the settled write index (the
  front end's crossing adds its own latency, :doc:`frontend`) the request is valid 58 cycles
  later (take, difference, division 50, offset, limit, past check, then as above).
* A group taken from the port is at the ring input in the next cycle (the output skid
  buffer); the header of a record takes one output cycle before its first data beat.

Assertions
----------

Parameter checks (configuration, rec_beat_t and read-port type widths, ``L`` dividing 8, the
record size fitting a ring slot). Known valids; request and output stability under
back-pressure; at most three bursts outstanding and never a response without one; bursts
requested in order, contiguous and only once written (the request's last sample below
``wr_idx``); every data beat's samples either delivered or markers, markers only after the end;
the trailer at its announced beat; one ``last`` per record; the number of samples taken from
the port in ``Run`` equal to those packed; the divider's result times ``D`` within ``D - 1`` of
the dividend (simulation-only check); one status update and at most one error event per
snapshot.

What was run
------------

On the tree of this commit (the unit wired into ``acg_top``, the register window forwarded,
IRQ_STATUS bit 6):

* Verilator 5.052 ``-Wall`` (``--cc`` of ``acg_top``, both configurations), slang ``-Wextra
  -Werror`` on ``acg_top`` (both configurations), Verible format and lint on ``rtl/snap`` and the
  edited register-file and top-level files: clean. ``make elab-wearable`` and
  ``make elab-handset`` (Yosys: no loop, multiple driver or latch): clean.
* A top-level snapshot test written from this page (five cases on the wearable top, outside
  the suite at the time of this run): every beat of every record, ``SNAP_STATUS``,
  ``SNAP_FIRST``, ``SNAP_DELIVERED``, ``SNAP_INFO`` and both interrupts equal to the reference
  model in each case: an absolute window of 4,088 samples at an odd index (3 records), a
  window 3,000 samples in the future (4,064 samples, ``waiting`` seen while it waited), a
  strobe window (``D = 2``, offset -37, 1,024 samples), an overtaken window (a two-slot ring
  the host did not free: ``SnapOverrun`` after 4,704 samples in 3 records, the last one
  completed with markers) and an overwritten window (``SnapRefusedOld``, no record; then a
  window inside the limit delivered). Four of the five runs then failed on that test's
  band-word scoreboard at the end of the stream (one word fewer than the played stream when
  the test ended), a check of the test's stream ending; the overwritten case passed whole.
* The same test's absolute and future cases on the handset top (8-sample groups, one per
  data beat): every record and register equal to the model, and both runs passed whole.
* In the suite, on the tree after power control landed: ``top_snap_absolute_wearable``
  (4,088 samples in 3 records), ``top_snap_strobe_wearable`` (1,024 samples),
  ``top_snap_overtaken_wearable`` (``SnapOverrun`` after 4,680 samples in 3 records),
  ``top_snap_overwritten_wearable`` (``SnapRefusedOld``, no record; then 2,032 samples just
  inside the limit) and ``top_snap_future_wearable`` (4,064 samples in 2 records) pass, every
  record equal to the model.
* With the unit in place: ``top_regs_*_wearable`` (11 tests: map, windows, code and
  performance, traffic, reset, interrupts, Q-Channel, quiesced, ``irq_dma`` plain and
  adversarial) and ``top_open_loop_wearable`` pass.
* Not run: the handset ``top_regs_*`` and tracking tests, synthesis and timing (the timing
  design above is an estimate), formal proofs, coverage.
