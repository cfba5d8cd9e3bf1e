Data formats
============

Bit 0 is the least significant bit. Multi-byte fields in memory are little-endian. A "beat" is
one 128-bit AXI data beat (16 bytes); records are whole beats and start on a beat boundary.

Sample word (``sbuf_word_t``)
-----------------------------

Eight samples, sample 0 the oldest. With ``b = sbuf_comp_bits`` (handset 5, wearable 3), sample
k occupies bits ``[2b*k +: 2b]``: Q in the low b bits, I in the high b bits, each signed two's
complement in ``-(2^(b-1)-1) .. 2^(b-1)-1``.

.. list-table::
   :header-rows: 1

   * - field
     - bits (handset)
     - meaning
   * - sample[k].q
     - ``[10k +: 5]``
     - Q component of sample k
   * - sample[k].i
     - ``[10k+5 +: 5]``
     - I component of sample k

The front-end FIFO word ``fe_word_t`` adds ``sos`` above the word: 1 on the first word after a
band start.

Channel configuration (``chan_cfg_t``)
--------------------------------------

Written by a channel START command (from the host's staging registers or from the handover
engine); constant while the channel runs.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - band
     - 1
     - band buffer read by the channel
   * - code_src
     - 1
     - 0 dual LFSR, 1 memory code
   * - mcode_slot
     - 5
     - memory-code slot
   * - code_len
     - 14
     - chips per code period (2..16,383)
   * - lfsr_a_len, lfsr_b_len
     - 4 each
     - register lengths (2..14), output stage
   * - lfsr_a_taps, lfsr_b_taps
     - 14 each
     - feedback taps, bit k-1 = stage k
   * - lfsr_a_init, lfsr_b_init
     - 14 each
     - state at each code-period start, bit k-1 = stage k
   * - lfsr_a_short
     - 14
     - register A reload interval in chips, 0 = none
   * - boc_en
     - 1
     - BOC(1,1) subcarrier sign
   * - sec_len
     - 8
     - secondary-code length 0..128 (0 and 1: none)
   * - sec_code
     - 128
     - secondary-code chips, bit i = chip i, 1 = minus
   * - epoch_periods
     - 8
     - code periods per epoch (1..255)
   * - loop_closed
     - 1
     - hold each epoch for its loop update (timing contract)

Channel start values (``chan_start_t``)
---------------------------------------

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - start_idx
     - 48
     - absolute band sample index of the first sample
   * - code_chip, code_frac
     - 14, 32
     - code phase at ``start_idx``
   * - sec_idx
     - 7
     - secondary-code chip at ``start_idx``
   * - period_idx
     - 8
     - code period within the epoch at ``start_idx`` (< ``epoch_periods``)
   * - carr_phase
     - 32
     - carrier phase at ``start_idx``

Shadow bank (``chan_shadow_t``)
-------------------------------

Two per channel: the host shadow (written by a host SHADOW commit) and the loop shadow (written
by the loop engine, tagged with its target epoch). Applied only at boundaries (timing contract in
:doc:`architecture`).

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - code_rate
     - 32
     - chips per sample x 2^32, at most ``CodeRateMax``
   * - carr_rate
     - 32
     - carrier cycles per sample x 2^32, signed
   * - profile
     - 3
     - finger-function profile (the loop shadow does not carry it)
   * - tap_spacing
     - 2
     - delay-line tap spacing minus one, in samples (the loop shadow does not carry it)

Channel context
---------------

Held in the lane's context RAM, loaded at each slot start and stored at its end. The exact bit
layout is the lane's (``doc/units/lane.rst``); the content is:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - code_chip, code_frac
     - 14, 32
     - code phase of the next sample
   * - lfsr_a, lfsr_b, lfsr_a_count
     - 14, 14, 14
     - generator state of the next chip and chips since the last A reload
   * - sec_idx, period_idx
     - 7, 8
     - secondary-code chip, code period within the epoch
   * - delay history
     - 60
     - replica bits of the 60 samples before the next sample
   * - carr_phase, carr_cycles
     - 32, 32
     - carrier NCO
   * - code_rate, carr_rate, profile, tap_spacing
     - 32, 32, 3, 2
     - NCO words and finger selection in force
   * - acc_i, acc_q
     - 32 x 2 per finger
     - finger accumulators of the open epoch
   * - epoch_idx, epoch_start
     - 32, 48
     - index and first sample of the open epoch
   * - flags
     - 16
     - open-epoch flags (``epoch_flags_t``)

Epoch record
------------

One record per channel and epoch in the epoch-record ring; ``4 + num_fingers/2`` beats
(handset 8 beats = 128 bytes, wearable 6 beats = 96 bytes).

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - [7:0]
     - record type ``RecEpoch`` = 0x01
   * - 0
     - [15:8]
     - channel
   * - 0
     - [31:16]
     - flags (``epoch_flags_t``): [18] ``shadow_loop``, [19] ``shadow_host``, [20] ``overrun``,
       [21] ``acc_overflow``, [22] ``partial``, [23] ``late_update``; the other bits 0
   * - 0
     - [63:32]
     - epoch index
   * - 0
     - [111:64]
     - start sample index (time tag)
   * - 0
     - [119:112]
     - band
   * - 0
     - [127:120]
     - lock status (``lock_status_t``, lock unit): [0] optimistic phase lock, [1] pessimistic
       phase lock, [2] code lock, [3] C/N0 valid, [4] bit sync, [5] false frequency lock,
       [7:6] reserved, 0
   * - 1
     - [47:0]
     - end sample index (exclusive)
   * - 1
     - [61:48]
     - code chip at the end index
   * - 1
     - [95:64]
     - code fraction at the end index
   * - 1
     - [127:96]
     - carrier phase at the end index
   * - 2
     - [31:0]
     - whole carrier cycles at the end index
   * - 2
     - [63:32]
     - code rate used in the epoch
   * - 2
     - [95:64]
     - carrier rate used in the epoch
   * - 2
     - [111:96]
     - C/N0 estimate, dB-Hz x 2^8, unsigned (lock unit; valid when lock status [3] is set)
   * - 2
     - [127:112]
     - reserved, 0
   * - 3
     - [31:0]
     - PLL discriminator (loop engine; 0 until present)
   * - 3
     - [63:32]
     - FLL discriminator (loop engine; 0 until present)
   * - 3
     - [95:64]
     - DLL discriminator (loop engine; 0 until present)
   * - 3
     - [99:96]
     - run generation of the channel (``chan_gen_t``: incremented by every accepted START)
   * - 3
     - [100]
     - symbol end: a data-symbol boundary falls at this epoch's end index (lock unit)
   * - 3
     - [101]
     - symbol valid: [102] and [118:103] hold the symbol that ended at the end index
   * - 3
     - [102]
     - symbol hard decision, 1 = negative sum
   * - 3
     - [118:103]
     - symbol soft value, signed (scaling in :doc:`units/lock`)
   * - 3
     - [119]
     - a false-frequency-lock carrier correction was applied with this epoch
   * - 3
     - [127:120]
     - reserved, 0
   * - 4 + f/2
     - [64(f mod 2) +: 32]
     - finger f accumulator I
   * - 4 + f/2
     - [64(f mod 2) + 32 +: 32]
     - finger f accumulator Q

Correlation-map record
----------------------

Written by the acquisition unit into the correlation-map ring (:doc:`units/acq`, "Correlation-map
records"): a dump of one map is B records (B = ``doppler_bins``), record r holding the memory
addresses ``d = r T/B .. (r+1) T/B - 1`` (T = ``gc_taps``) in dump order, that is ``S T`` values
(S = ``gc_sections``): for each address d in turn, the entries ``e = s B + b`` for
``e = 0 .. S B - 1`` (section s, bin b; section s and address d give the code and hypothesis
of the value as :doc:`units/acq` states). Beat 0 is the header (``acg_acq_pkg::map_header_t``):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [7:0]
     - record type ``RecCorrMap`` = 0x02
   * - [15:8]
     - job tag
   * - [23:16]
     - record index r (0 .. B-1)
   * - [31:24]
     - format: 0 amplitude (16 bits per value), 1 complex coherent (bypass: I in bits [15:0],
       Q in [31:16] of a 32-bit value)
   * - [47:32]
     - coherent interval q of a bypass dump; 0xFFFF for the final map
   * - [63:48]
     - value count ``S T``
   * - [111:64]
     - start sample index n0 of the dwell
   * - [113:112]
     - log2 of the code count G
   * - [115:114]
     - rate code

From beat 1 the values follow as one little-endian bit stream, value v at bits ``[16v +: 16]``
(amplitude) or ``[32v +: 32]`` (complex): ``S T / 8`` beats (handset 256, wearable 16) or
``S T / 4`` beats (handset 512, wearable 32).

Job-done record
---------------

One per job on the correlation-map ring, after the job's map records (``acg_acq_pkg``:
``job_beat0_t``, ``job_beat1_t``, ``peak_rec_t``, ``job_beat10_t``); 11 beats.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - [7:0]
     - record type ``RecJobDone`` = 0x04
   * - 0
     - [15:8]
     - job tag
   * - 0
     - [23:16]
     - status (:doc:`units/acq`, "Statuses")
   * - 0
     - [31:24]
     - valid peak entries, 0 .. 8
   * - 0
     - [47:32]
     - handover channel, 0xFFFF for none
   * - 0
     - [48], [49], [50]
     - detected, confirmed, handed over
   * - 0
     - [111:64]
     - start sample index n0 of the detection dwell (0 for a refused descriptor)
   * - 1
     - [31:0]
     - noise floor F of the detection dwell
   * - 1
     - [63:32]
     - correlator running cycles of the job
   * - 1
     - [95:64]
     - job cycles
   * - 1
     - [127:96]
     - noise floor of the confirmation dwell (0 if none)
   * - 2 + k
     - 
     - peak record k (below), k = 0 .. 7; entries beyond the valid count are 0
   * - 10
     - [15:0], [23:16], [31:24], [63:32]
     - confirmation peak 0: hypothesis, bin, code, amplitude (0 if no confirmation)
   * - 10
     - [111:64]
     - handover start index (0 without handover)

Snapshot record
---------------

Written by the snapshot unit into the snapshot ring (:doc:`units/snap`): a snapshot of ``N``
samples from band sample ``n0`` is ``ceil(N / 2032)`` records (at least one); record ``r``
announces ``A = min(2032, N - 2032 r)`` samples from index ``n0 + 2032 r`` (``A = 0`` for the
closing record of a snapshot that ended at a record boundary or before its first sample). A
record is ``A / 8 + 2`` beats: the header, ``A / 8`` data beats, the trailer (the ring input's
``last``). A full record is 256 beats, one 4 KiB slot.

Header (beat 0, ``acg_snap_pkg::snap_header_t``):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [7:0]
     - record type ``RecSnapshot`` = 0x03
   * - [15:8]
     - band
   * - [23:16]
     - snapshot sequence number (``SNAP_STATUS[23:16]`` of its ARM)
   * - [27:24]
     - stored bits per component ``b`` (``sbuf_comp_bits``: handset 5, wearable 3)
   * - [31:28]
     - sample format: 0 = interleaved signed bytes I, Q, 8 samples per beat
   * - [63:32]
     - record index r within the snapshot
   * - [111:64]
     - first sample index of the record, ``n0 + 2032 r``
   * - [127:112]
     - samples announced ``A`` (0 .. 2032, a multiple of 8)

Data beat ``j`` (beats ``1 .. A / 8``): samples ``n0 + 2032 r + 8 j + k``, ``k = 0 .. 7``,
sample k at bits ``[16k +: 16]``, I at ``[16k +: 8]`` and Q at ``[16k + 8 +: 8]``, each the
stored two's-complement component sign-extended to 8 bits. A sample position at or after the
first lost sample holds the marker I = Q = -128 (0x80), which no stored sample takes.

Trailer (beat ``A / 8 + 1``, ``acg_snap_pkg::snap_trailer_t``):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [3:0]
     - status of the snapshot at this record's end (``snap_status_e``: 0 ok, 1 overrun,
       2 band stopped, 3 aborted); 0 in every record but the last
   * - [7:4]
     - reserved, 0
   * - [8]
     - last record of the snapshot
   * - [15:9]
     - reserved, 0
   * - [31:16]
     - samples delivered in this record (``A`` unless the snapshot ended in it); positions
       ``delivered .. A - 1`` hold markers
   * - [63:32]
     - samples delivered in the snapshot up to the end of this record
   * - [111:64]
     - index after the record's last delivered sample (the first lost index when the snapshot
       ended in it)
   * - [119:112]
     - snapshot sequence number
   * - [127:120]
     - reserved, 0

Rings and ring indices
----------------------

A ring is a power-of-two number of slots of one record size in system memory. Its registers
(:doc:`registers`): base (40 bits, aligned to 4 KiB), log2 of the slot count (size 2^1 ..
2^16), slot size in beats (fixed per ring type), the hardware write index ``WR`` and the host
read index ``RD``, both counting slots modulo 2^32; the slot of index i is at
``base + (i mod size) * slot_bytes``. The whole ring lies below 2^40.

.. list-table::
   :header-rows: 1

   * - ring
     - slot size
     - records in a slot
   * - 0 epoch records
     - ``4 + num_fingers/2`` beats (handset 128 bytes, wearable 96 bytes)
     - one epoch record, filling the slot; consecutive slots are contiguous
   * - 1 correlation maps
     - ``1 + gc_sections * gc_taps / 4`` beats (handset 8,208 bytes, wearable 528 bytes)
     - one record from the slot start; the bytes after a shorter record are not written; a
       longer record is cut at the slot size
   * - 2 snapshots
     - 256 beats (4 KiB)
     - one snapshot record from the slot start; a full record (2,032 samples) fills the slot

A slot's bytes are valid only once ``WR`` has passed its index; the bytes of a slot the host has
not yet freed are never written. The ring holds ``WR - RD`` unread records; it is full when
``WR - RD = size``. ``WR`` advances only after every beat of the record at the old ``WR`` has
been written and its B response received with OKAY: a record is exposed only when it is in
memory. A full ring holds new records in the ring engine's queue and never overwrites unread
records. An epoch record for which the queue has no room waits at the ring's input while a slot
is free for it; when no slot is free the newest epoch record is dropped and counted
(``dropped`` counter), never an unread or queued one; the correlation-map and snapshot rings
back-pressure their producers instead. Any
SLVERR or DECERR stops that ring: ``WR`` stays at the failing record, the address and response
are logged, the error interrupt is raised; other rings keep running.

Acquisition job descriptor
--------------------------

Descriptors are 128 bytes (8 beats) in a host-written ring in system memory, read by the job
queue through the AXI4 read channel (``acg_acq_pkg::acq_desc_t``). Meanings and checks are in
:doc:`units/acq`. Reserved bits must be 0.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - [7:0]
     - job tag
   * - 0
     - [10:8]
     - priority, 0 lowest .. 7
   * - 0
     - [12]
     - band
   * - 0
     - [17:16]
     - rate: 0 1x (A = 4), 1 2x (A = 2), 2 4x (A = 1)
   * - 0
     - [19:18]
     - groups: log2 of the number of codes G (1, 2 or 4 codes)
   * - 0
     - [20], [21], [22]
     - map dump, bypass (complex coherent dumps, no peaks), handover (confirm, then hand over)
   * - 0
     - [24]
     - start mode: 0 absolute start index, 1 start index behind the write index
   * - 0
     - [36:32]
     - map shift (right shift of map values)
   * - 0
     - [63:48]
     - ``ncoh``: blocks of ``gc_taps`` correlator samples per coherent interval
   * - 0
     - [79:64]
     - ``ncnc``: coherent intervals summed non-coherently
   * - 0
     - [95:80]
     - ``phase_count``: hypotheses per code that enter the peak list (1 .. H)
   * - 0
     - [111:96]
     - detection threshold, 12.4 fixed point, times the noise floor
   * - 0
     - [127:112]
     - requantizer magnitude threshold ``qthr``
   * - 1
     - [47:0]
     - start sample index (mode 0) or offset behind the write index (mode 1)
   * - 1
     - [95:64]
     - ``dopp_centre``: carrier-rate word of the centre (IF plus Doppler), cycles per band
       sample x 2^32, signed
   * - 1
     - [127:96]
     - ``dopp_step``: bin spacing, same units, signed
   * - 2
     - [31:0]
     - ``code_rate``: chips per band sample x 2^32 (at most ``CodeRateMax``)
   * - 2
     - [45:32], [95:64]
     - replica phase ``rho`` at correlator sample 0: chip, fraction
   * - 3 + g
     - [0]
     - code description g (g = 0 .. 3; the first G are used): code source, 0 LFSR, 1 memory
   * - 3 + g
     - [1]
     - BOC(1,1)
   * - 3 + g
     - [3:2]
     - handover template
   * - 3 + g
     - [8:4]
     - memory-code slot of the tracking channel (handover of a memory code)
   * - 3 + g
     - [29:16]
     - code length in chips (32 .. ``acq_code_chips`` / G)
   * - 3 + g
     - [35:32], [49:36], [63:50], [77:64]
     - LFSR A: length, taps, initial state, short-cycle length (as ``chan_cfg_t``)
   * - 3 + g
     - [81:78], [95:82], [109:96]
     - LFSR B: length, taps, initial state
   * - 3 + g
     - [103:64]
     - memory code (code source 1): byte address of the chips in system memory, 16-byte
       aligned, chip k in bit ``k mod 8`` of byte ``k / 8`` (overlays the LFSR fields)
   * - 7
     -
     - reserved

Peak record
-----------

Eight per job, beats 2 .. 9 of the job-done record (``acg_acq_pkg::peak_rec_t``).

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [15:0]
     - hypothesis h (code phase: :doc:`units/acq`, "Hypothesis index")
   * - [23:16]
     - Doppler bin b
   * - [31:24]
     - code index g (0 .. G-1)
   * - [63:32]
     - amplitude N (final non-coherent sum)
   * - [127:64]
     - reserved, 0
