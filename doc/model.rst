Reference model
===============

``dv/model/acg_model`` is the block's one transaction-level reference model, a Python/NumPy
package written from the specification (:doc:`architecture`, :doc:`formats`, :doc:`registers`)
and never from the RTL. Tests take their expected values from it. It is bit-exact, with integer
arithmetic only, for everything the design computes: stored samples, buffer words and read
status, replica bits, finger values, accumulators, NCO phases, epoch outputs and epoch
records. The stimulus generator (composite signals) is floating point and is not part of the
bit-exact path.

Scope
-----

.. list-table::
   :header-rows: 1

   * - module
     - covers
   * - ``params``
     - the constants of ``acg_pkg`` the model needs, typed again, and the two configurations
       (``CFG_HANDSET``, ``CFG_WEARABLE``, ``CONFIGS``); ``epoch_flags_t`` bits
       (``FLAG_*``, ``encode_flags``, ``decode_flags``); ``decim_factor``
   * - ``codes``
     - GPS L1 C/A (PRN 1..32), GPS L5 I5 and Q5 (PRN 1..10), Galileo E5a-I (codes 1..8) and
       E5a-Q (codes 1..6) as direct chip sequences and as settings of the generic dual-LFSR
       generator; the generic generator itself; the secondary codes NH10, NH20, CS20 (E5a-I),
       CS100 (E5a-Q, codes 1..6), CS25 (E1-C); packing helpers for ``chan_cfg_t`` and memory
       codes
   * - ``signals``
     - composite stimulus: satellites with code, BOC(1,1), secondary code, data bits, code
       phase, attenuation, carrier Doppler with the consistent code Doppler, complex Gaussian
       noise; quantization to 2- or 4-bit sign/magnitude port codes; deterministic per seed
   * - ``frontend``
     - one port's conditioner from a band start: unpacking, pulse blanking and its count,
       histogram windows, the polyphase filter with the generated table, round half to even,
       saturation, packing into buffer words, the start-tag offset
   * - ``sbuf``
     - ``sbuf_word_t`` packing and unpacking, the read-status rules, a circular buffer that
       is written word by word and read in groups
   * - ``codegen``
     - code NCO, Gold generator or memory code, BOC and secondary signs, the replica delay
       line and the finger functions (``ReplicaGen``); finger-function register encoding and
       the standard strobes; the START configuration checks
   * - ``lane``
     - the carrier table built from its formula, the carrier NCO, and the lane: lane groups and
       pre-integration windows of ``preint_samples`` aligned to the epoch start (the last one
       cut by the boundary or an overrun), wipe-off, window sums, mixing at the table phase of
       the window centre, saturating accumulation per window, epoch boundaries, the partial
       first epoch, host shadow commits, loop updates, the late updates of loop-closed
       channels at boundaries, an overrun stop
   * - ``loop``
     - the tracking-loop engine of :doc:`units/loop`: parameter switches, lock-driven
       profiles, initialization epochs with the re-base, the long coherent integration over
       symbols, block normalization, the CORDIC angle, the PLL, FLL and DLL discriminators, the
       predictive carrier filter and the code filter, the NCO words with aiding, override, hold
       updates and the code clamp, the per-channel state, the records' loop and lock fields
       (``LoopEngine``); the register window at transaction level (``LoopRegs``); the host's
       coefficient design
   * - ``lock``
     - the lock, C/N0 and bit-sync unit of :doc:`units/lock`: prompt, phase lock detectors and
       their counters, restarts, the C/N0 blocks, smoothing and table logarithm, code lock, the
       energy search and code symbol timing, symbols, the false-lock detector and its
       correction, the lock-change interrupt (``LockUnit``); the register window at transaction
       level (``LockRegs``); the host's ``cn0_ofs``, prompt shift and correction formulas
   * - ``records``
     - epoch-record bytes and their decoding
   * - ``acq`` (``acq_desc``, ``acq_dwell``, ``acq_job``, ``acq_records``)
     - the group-correlator acquisition unit of :doc:`units/acq`: descriptor, checks, dwell,
       job with confirmation and handover, job queue, correlation-map and job-done records
       (section "Acquisition" below)
   * - ``snap``
     - snapshot capture (:doc:`units/snap`, :doc:`formats` "Snapshot record"): every beat of
       every record of a snapshot from the band samples, for a given end (status and samples
       delivered), the markers of lost samples, the closing record of an early end at a record
       boundary; the strobe mode's start index, the arm and past checks, SNAP_STATUS after an
       end and which statuses raise the error event (section "Snapshot capture" below)

Not modelled yet: slot scheduling and deadlines (the model is stated in epochs, never cycles,
as the timing contract is), DMA rings, the register file,
time capture, FIFO overflow. The lock unit's model is stated in epochs; the cycle timing of its
interrupt event and commands is checked by the tests.

Conventions
-----------

* Chips, replica bits, secondary-code chips and data bits are logic values 0/1, 0 meaning +1.
* Dicts carry the fields of the SystemVerilog structs under the same names: ``chan_cfg_t``
  (``codes.make_chan_cfg`` fills defaults), ``chan_start_t``, ``chan_shadow_t``,
  ``epoch_out_t``.
* Fields that are plain logic vectors in the RTL are returned as unsigned bit patterns
  (``carr_rate``, ``carr_cycles``, ``code_frac``, ``carr_phase``); accumulators (``acc_t``,
  signed) are signed integers. Inputs accept a signed or unsigned ``carr_rate``.
* Band samples are given as arrays indexed by band sample index (``base_idx`` shifts the
  origin).

API
---

``codes``
   ``gps_ca_chips(prn)``, ``gps_l5_i5_chips(prn)``, ``gps_l5_q5_chips(prn)``,
   ``gal_e5a_i_chips(prn)``, ``gal_e5a_q_chips(prn)``: ``np.ndarray`` of uint8 0/1, one code
   period. ``gps_ca_gen_cfg(prn)`` and the ``*_gen_cfg`` counterparts: dict of
   ``lfsr_a_len``, ``lfsr_a_taps``, ``lfsr_a_init``, ``lfsr_b_len``, ``lfsr_b_taps``,
   ``lfsr_b_init``, ``lfsr_a_short``, ``code_len``. ``gold_chips(gen_cfg, n=None)``: the
   generic generator from a period start, n chips (default one period). ``nh10()``,
   ``nh20()``, ``e5a_i_secondary()``, ``e5a_q_secondary(prn)``, ``e1c_secondary()``.
   ``sec_code_word(chips) -> (sec_len, sec_code)``, ``mcode_words(chips)`` (the 128
   ``MCODE_DATA`` words of a slot), ``make_chan_cfg(gen_cfg=None, sec_chips=None, **fields)``.

``signals``
   ``Satellite`` (dataclass: ``chips``, ``chip_rate_hz``, ``code_phase_chips``,
   ``doppler_hz``, ``amplitude``, ``data_bits``, ``bit_period_codes``, ``boc``, ``sec_code``,
   ``carrier_phase_cycles``, ``carrier_hz``). The code phase at sample n is
   ``code_phase_chips + chip_rate_hz (1 + doppler_hz / carrier_hz) n / fs``; the integer part
   of ``code_phase_chips / len(chips)`` is the code period at sample 0, which selects the
   secondary chip and the data bit. ``composite(sats, fs_hz, n_samples, noise_sigma, seed,
   if_hz=0.0)``: complex128, noise of ``noise_sigma`` per component.
   ``quantize_signmag(x, bits, scale, port_bits=None) -> (i_codes, q_codes)``: uint8 port
   codes, nearest level ``2m+1`` of ``scale * x``, sign in bit ``bits-1``; with a wider
   ``port_bits`` the code sits in the top bits.

``frontend``
   ``FrontEnd(port_bits, fmt, decim, shift, blank_thr=0, blank_win=0, hist_win=0,
   comp_bits=5, coefs=None)``: ``decim`` is the ``decim_e`` code; a configuration the band
   enable refuses raises ``ValueError``; the filter table comes from
   ``acg_model.fe_coef_table`` (written by the front end's generator) unless ``coefs`` is
   given. ``run(i_codes, q_codes) -> FeResult`` with ``i``, ``q`` (every output sample),
   ``words`` (the complete buffer words), ``blank_count``, ``blanked``, ``hist_i``,
   ``hist_q`` (completed windows, 16 counts each), ``start_tag_offset`` (``D - 1``: the start
   tag minus the port count of the first input sample), ``decim``. Each ``run`` is a band
   start.

``sbuf``
   ``pack_words(i, q, comp_bits)``, ``unpack_words(words, comp_bits)``,
   ``read_status(first_idx, last_idx, wr_idx, sbuf_words, guard=256, running=True)``,
   ``SampleBuffer(words, guard=256, comp_bits=5)`` with ``status(first_idx, last_idx,
   wr_idx=None)``, ``write_samples``, ``write_word``, ``read(start_idx, num_groups, group)``,
   ``start()``, ``stop()`` (created running).

``codegen``
   ``ReplicaGen(cfg, start, shadow, mcode=None)``: ``samples_to_boundary()``,
   ``generate(n, weights=None)`` (chip, fraction, code, BOC and secondary bits, replica bits
   and, with a weight matrix, the finger values ``F_f(n)`` of the next n samples),
   ``apply_shadow(shadow)``. ``finger_weights_from_profile(profile, num_fingers=None)``: a
   fingers x 16 weight matrix from lists of weights, packed ``finger_func_t`` integers or
   ``(PROFILE_LO, PROFILE_HI)`` pairs. ``encode_finger_func``, ``decode_finger_func``,
   ``profile_regs``, ``strobe_weights(kind, center)`` (``tap``, ``simple``, ``bipolar``,
   ``asymmetrical``), ``chan_cfg_errors(cfg, shadow, acg_cfg=None, loop_present=False)``.

``lane``
   ``LaneModel(cfg=None, lane_samples=None, comp_bits=None, num_fingers=None,
   loop_present=False, preint_samples=None)`` (``cfg``: ``'handset'``, ``'wearable'`` or a dict
   of ``acg_cfg_t`` fields; ``preint_samples`` must be ``lane_samples`` times a power of two of
   at most ``num_fingers``). ``run_channel(samples_i, samples_q, chan_cfg, chan_start, shadows, profiles,
   mcode=None, n_epochs=1, *, chan=0, base_idx=0, loop_updates=None, late_epochs=(),
   overrun_idx=None) -> list[dict]``, each dict with exactly the fields of ``epoch_out_t``:
   ``chan``, ``epoch_idx``, ``start_idx``, ``end_idx``, ``flags`` (packed
   ``epoch_flags_t``), ``code_chip``, ``code_frac``, ``carr_phase``, ``carr_cycles``,
   ``code_rate``, ``carr_rate``, ``acc_i``, ``acc_q``. Fewer than ``n_epochs`` come back when
   the samples end first. An illegal START configuration raises ``ValueError``
   (``LaneModel.chan_cfg_errors`` lists the reasons). ``COS_TABLE``, ``SIN_TABLE``,
   ``CarrierNco``, ``run_channel(...)`` (module level, with ``cfg=``).

``loop``
   ``LoopEngine(cfg=None)``: ``set_coef(s, k, mant, shift)`` (k = 0 .. 9: K1, K2, K3, F2, F3, G,
   W, Q, D6, D7), ``set_mode(s, mode)`` (``MODE_FLL_WIDE``, ``MODE_COH_SYM``),
   ``write_params(chan, values, groups=None, timing=TIMING_NOW, at_epoch=0)`` (a WRITE command,
   into the active set or the pending one), ``reset_state(chan)`` (RESET), ``process(epoch_out,
   lock) -> {update, record, trace}`` (``lock`` the ``lock_info_t`` fields with ``status`` as
   the lock byte; ``update`` the ``loop_upd_t`` fields or None, ``record`` the fields of
   ``epoch_rec_in_t``); ``params``, ``pending``, ``state``, ``coefs``, ``modes``, ``epochs``,
   ``updates``, ``switches``. The host's coefficient design of the unit page: ``design_pll``,
   ``design_fll``, ``design_dll``, ``coef_w``, ``profile_values``, ``coef_set``. State fields
   not written since reset read as None (unknown), as a hold update's words before any update.
   Results that would depend on parameter groups never written raise ``LoopUnknown``.
   ``LoopRegs(engine).access(offset, write, wdata, wstrb) -> (rdata, error)``; a command
   completes at once (the design's busy time is not modelled). ``atan2_cordic``, ``norm16``,
   ``envelope``, ``dll_ratio``, ``coef_term``, ``carrier_filter``, ``code_filter``;
   ``carrier_coefs``, ``code_coefs``, ``coef_encode``, ``coef_set`` (host formulas, floating
   point).

``records``
   ``pack_epoch_record(epoch_out, num_fingers, *, band=0, lock_status=0, cn0=0,
   pll_disc=0, fll_disc=0, dll_disc=0) -> bytes``; ``unpack_epoch_record(data, num_fingers)``.

Snapshot capture
----------------

``snap`` gives what the snapshot unit writes into the snapshot ring, bit for bit, from the
stored band samples (the ``FrontEnd`` result's ``i`` and ``q``, indexed by band sample). Where
a snapshot that ends early stops is decided by timing (when the writer overtakes it, when the
band stops or an ABORT arrives), so the end is an input, as ``overrun_idx`` is for the lane:
``SnapEnd(status, delivered)``, which a test reads from the design's last trailer and bounds
independently (the first lost index on a read-port group, the writer past it by the buffer's
depth).

Entry points
   ``snapshot_records(samples_i, samples_q, n0, length, *, band, seq, comp_bits,
   base_idx=0, end=None) -> list[list[int]]``: the records, each a list of 128-bit beats
   (header, ``A / 8`` data beats, trailer); none for a refusal. ``header_beat``,
   ``trailer_beat``, ``data_beat``, ``decode_header``, ``decode_trailer``;
   ``strobe_start(capture, start_tag, decim, offset)`` (``None`` when refused with
   ``SnapRefusedBefore``), ``arm_refusal``, ``past_refused``; ``status_after(prev, end, seq)``
   (SNAP_STATUS once a snapshot has ended), ``raises_error_event(status)``. Constants: record
   and beat sizes, ``MARKER``, the ``SNAP_*`` statuses and the SNAP_STATUS bits.

Not modelled: cycle timing (``busy`` and ``waiting`` are checked by the tests against the
page), the read bursts, the ring's back-pressure.

Acquisition
-----------

``acq`` is the acquisition unit's model; its docstring lists the whole API. It computes every
value of :doc:`units/acq` with integer arithmetic: the input stage (sums of A band samples,
centre-carrier removal with the lane's table, two-bit requantization), the replica of each
code group (code NCO, Gold codes from ``codes.gold_chips``, memory codes from bytes, BOC), the
partial correlations Z of every section, chain position and cycle, the mixer bank with the
staircase tables, the coherent copies with ``sat_24``, the amplitudes, the non-coherent sums
with ``usat_32``, bypass, the final map in memory (dump) order, the peak list with its tie rule
and ``phase_count``, the noise floor and the detection rule; the replica end ``P_g(N T)`` and
the first period start in ``H <= m < N T``; the confirmation dwell and rule, the handover start
values and configuration, channel allocation, every status, the map and job-done records as
128-bit beats, and the descriptor ring with priority dispatch and read errors.

Entry points
   ``acq_cfg(name)`` (``AcqCfg``: S, T, B, Gmax, K, U, P); ``Descriptor``, ``CodeDesc``,
   ``encode_descriptor``, ``decode_descriptor``, ``check_descriptor``, ``HoTemplate``;
   ``run_dwell(samples, dwell, cfg, abort=None) -> DwellResult`` (final map, peaks, floor,
   detection, ``rho_end``, ``wrap``, map records); ``run_job(samples, desc, cfg, wr_idx=,
   templates=, mem=, channels=, abort=) -> JobResult`` (status, dwells, handover, records in
   the order the unit writes them, the mask of the predicted job-done bits);
   ``AcqQueue`` / ``run_queue`` (dispatch order and the records of a descriptor ring).
   Band samples are a complex integer array indexed by absolute band sample index.

The correlator is vectorized: the partial correlations of a chunk of blocks are one batched
matrix product of a strided view of the correlator samples (T x T windows) with the replica
blocks of every section, exact in float64 (sums of at most 3 T small integers); saturation is
applied block by block whenever a running sum could reach the limit. A handset dwell of 200
blocks takes about 0.3 s.

Not modelled: the cycle counts (job cycles, correlator running cycles, busy fraction, handover
latency; the job-done record's two cycle fields are outside the bit-exact contract, the model
writes 0 there and ``JOB_DONE_MASK`` clears them), the register window and interrupts, the
map ring's slots and back-pressure, the wait for samples not yet written, the AXI burst split
of a read. A read or buffer error is an input: ``mem`` raises ``AcqReadError``, and ``abort``
gives the first sample of the first group read back as ``SbufOverrun`` or stopped.

Readings of the acquisition page where it leaves a choice (the RTL must agree or the page
must say otherwise):

* A detection without ``handover`` ends with ``Detected`` (the page's status list also puts
  "detection without handover" under ``Done``); a job that does not detect ends with ``Done``.
* Descriptor checks come first; the start index is resolved after them (a refused descriptor
  never gives ``StartInvalid``); ``StartInvalid`` and refused records carry n0 = 0.
* ``NotConfirmed`` is decided before the period-start search: ``NoBoundary`` only for a
  confirmed job.
* A cut dwell (``Overrun``, ``BandStopped``) gives no peaks even when the cut is in the
  confirmation; the detected bit keeps the detection's result. In bypass, the intervals whose
  samples all lie before the cut are dumped.
* ``HoCfgError``: the job-done record names the channel and its start index, with the
  handed-over bit clear.
* A descriptor read that errors gives a job-done record with tag 0; the jobs already
  dispatched (running or with their codes loaded) complete. TAIL increments once a
  descriptor's read is answered OKAY; a failed read leaves it at that descriptor.
* Dispatch: the next job is dispatched when a job starts on the correlator, and a dispatched
  entry is refilled at once; records of refused, invalid and read-error jobs are written at
  their dispatch, before the records of the job then running.

Timing contract in the model
----------------------------

``shadows`` is a list of ``(epoch, shadow)``. The first entry is ``(0, shadow)``, the shadow
written by START, which sets no flag. A further entry for epoch 0 is a SHADOW commit while the
channel is starting: it applies at the start and sets ``shadow_host`` in epoch 0. An entry for
epoch e >= 1 is a commit applying at boundary ``B_e`` (``shadow_host`` in epoch e); fields it
leaves out keep the values in force. ``loop_updates`` is a list of ``(target_epoch, {code_rate,
carr_rate})``: the update applies at ``B_target`` with ``shadow_loop``, unless a host commit
applies at the same boundary (the host wins, only ``shadow_host`` is set), a host commit
applied at the boundary before (nothing applies), or the epoch is in ``late_epochs`` (its
update arrived after the boundary and is dropped). A channel with ``loop_closed`` = 1 gets
``late_update`` at every boundary from epoch 2 on that takes neither a host commit nor a loop
update and does not follow a host commit's boundary; its NCO words stay. New words act from the
boundary sample on: the NCO state reported at the end index is the one reached with the old
words.

``overrun_idx`` is the first sample of the group returned as ``SbufOverrun``; it must be a
group start of the open epoch. That epoch is emitted with the samples before it, its NCO state
at that sample and the ``overrun`` flag, and the channel stops. An overrun at the start sample
gives an empty epoch flagged ``partial`` and ``overrun``.

Choices where the specification is silent
-----------------------------------------

These are the model's readings; the RTL and the specification must agree with them or the
specification must say otherwise.

* The histogram counts the input codes before blanking ("unblanked input"), every valid sample,
  in windows counted from the band start.
* Register tap and initial-state bits above a register's length address no stage and are
  ignored.
* A memory code with ``code_len`` above the 4,096 chips of a slot is refused by the model
  (raises). The memory-code slot check applies only with ``code_src`` = memory, the LFSR
  length check only with the Gold generator.
* ``carr_cycles`` starts at 0 at the channel start (``chan_start_t`` has no field for it).
* A loop update that arrives after its boundary is never applied by the model. The channel
  state RAM keeps the whole 32-bit target epoch (:doc:`units/chanram`, "Loop shadow"), so the
  design would apply one only 2^32 of the channel's boundaries late; no test sends a late one
  of that kind.
* A start ``sec_idx`` at or above ``sec_len`` (``sec_len >= 2``) and a shadow with
  ``code_rate`` above ``CodeRateMax`` are refused by the model (raise).
* ``epoch_out_t`` has no band; the epoch record's band byte is an argument of
  ``pack_epoch_record``.
* The generated FIR table is read under the name ``COEFS`` or ``FIR_COEF`` (a dict keyed by
  the decimation factor).
* Loop engine: the record's band is the channel's loop parameter ``band`` (:doc:`units/loop`,
  "Record fields"); the tests keep it equal to the epoch's ``band``. A register read is
  accepted with any strobe (the register file forwards reads with ``wstrb = 0``); only writes
  need the full strobe. A command acts at once in the model; a test waits for the design's
  busy flag to clear, or applies the command between the epochs the design took before and
  after it.

The code generator's unit page (:doc:`units/codegen`) sets ``code_len >= 6`` and
``lfsr_a_short`` of 0 or at least 6 as limits of the implementation; the model follows the
specification (``code_len >= 2``), so tests of the RTL must keep to those limits until they
are resolved.

Sources of the typed figures
----------------------------

Only the figures the codes need are typed, each from its interface specification:
*Navstar GPS Space Segment/Navigation User Segment Interfaces* (IS-GPS-200), C/A-code
generation and its code phase assignments table (G2 phase selectors, G2 delays, first 10 chips
in octal); *Navstar GPS Space Segment/User Segment L5 Interfaces* (IS-GPS-705), code generation
and its code phase assignments table (XB code advances, initial XB code states) and the
Neuman-Hofman codes; *European GNSS (Galileo) Open Service Signal-In-Space Interface Control
Document*, spreading codes (E5a base-register polynomials and start values, the primary-code
listings, the secondary codes).

Independence checks
-------------------

The self-checks in ``dv/model/tests`` (pytest; they need nothing outside the project) prove the
model against values that do not come from it:

.. list-table::
   :header-rows: 1

   * - check
     - against
   * - ``test_codes_gps_ca``
     - the first 10 chips in octal for PRN 1..32; the phase-selector code equals the generic
       generator started at the state derived from the G2 delay (two columns of the table)
   * - ``test_codes_gps_l5``
     - the XB code advance re-applied by the test's own register gives the typed initial XB
       state (two columns of the table); the advance-built code equals the generic generator;
       the XA state 1111111111101 on its last chip before the short-cycle reset
   * - ``test_codes_gal_e5a``
     - the first 64 chips of each code from the ICD's primary-code listings (hexadecimal), for
       the direct form and the generic generator, which agree on all 10,230 chips
   * - ``test_codes_secondary``
     - the binary and hexadecimal notation of the specifications; ``chan_cfg_t`` packing
   * - ``test_gold_generic``
     - a separate stage-list implementation of the generic generator, random settings,
       including ignored high bits, short cycles and output past one period
   * - ``test_fe_fir``, ``test_fe_coef_table``
     - a plain convolution with exact ``Fraction`` rounding (half to even) and clamping, for
       every decimation factor, shift and storage width, with stand-in tables and with the
       generated table; the table's own constraints (4 D signed 10-bit taps summing to 256)
   * - ``test_fe_unpack``, ``test_fe_blanking``, ``test_fe_histogram``
     - levels and bins typed by hand; the blanking rule and the histogram counted directly;
       refused configurations
   * - ``test_sbuf_words``, ``test_sbuf_status``
     - a word worked by hand; the status edges; a wrapped buffer read back
   * - ``test_lane_vs_slow_reference``, ``test_lane_random_sweep``
     - ``slow_lane.py``, a sample-by-sample re-derivation of the code generator and lane
       formulas that imports nothing from the model (per-chip register stepping with reloads,
       a 61-position delay line, per-sample NCOs, window sums closed at the centre phase
       computed as ``floor(theta(n0) + (M - 1) rate / 2)``): every field of every epoch equal,
       over directed scenarios (partial starts, truncated groups and windows, short cycles,
       BOC, secondary and memory codes, commits, loop updates and the late updates of
       loop-closed channels, carrier wraps both ways, overruns inside a window, windows of one
       to four lane groups, carrier rates at and beyond the residual-carrier limit, the
       maximum code rate, a real C/A code) and 40 random channels with random window
       lengths
   * - ``test_lane_saturation``, ``test_lane_saturation_per_group``
     - accumulator values worked out by hand: saturation in both directions, and saturation
       applied once per pre-integration window rather than per lane group
   * - ``test_lane_window_phase``
     - accumulators and NCO states worked out by hand: the table phase of a full and a cut
       window at the window centre (not its first sample), ``floor(rate / 2)`` of an odd
       negative rate, the wrap count
   * - ``test_lane_preint_loss``
     - ``acg_indep.preint_float``, a floating-point correlation written from the correlator
       thesis (section 4.2.3) that imports nothing from the model: mixed per sample and once
       per window at the exact centre phase; the window reference within 0.02 dB of the
       theory's ``|sin(pi N x) / (N sin(pi x))|``, the model's prompt power within 0.07 dB of
       it and within the specification's 0.29 dB up to the residual-carrier limit, at 0 to
       twice the limit in both directions on both configurations
       (``FIGURE lane_preint_loss_model``)
   * - ``test_carrier_table``
     - the formula evaluated with NumPy's rounding; mirror, half-turn and quarter-turn
       symmetries; no zero entry
   * - ``test_finger_functions``
     - register encoding worked by hand; the strobes of the correlator thesis, table 9
   * - ``test_records``
     - a record assembled with ``struct`` from the formats table, 8 and 4 fingers
   * - ``test_loop_cordic``, ``test_loop_discriminators``
     - floating-point atan2, atan, hypot and the exact ratio within bounds derived from the
       algorithms; a NumPy restatement of the CORDIC; the zero vector's angle 0; a radix-4
       restoring division; the DLL slope on a triangular peak at Dc = 0.1 and 1
   * - ``test_loop_filters``
     - exact rational coefficient terms; the estimator error matrix's poles against the
       thesis prototype's mapped poles; the realized noise bandwidth of a floating-point
       restatement of the whole delayed loop within 2 % over Bp Tm <= 0.3 (and the earlier
       zero-delay filter diverging there); the FLL poles; the predictor against the page's
       equations written out again in integers
   * - ``test_loop_engine``
     - updates, records and state worked by hand: re-bases without counting the aiding twice,
       the false-lock correction, a signed ratio, the zero prompt, parameter switches at a
       commit and at an epoch, lock-driven profiles, the long integration and hold updates,
       the consecutive-quarter rule, update and record rules, the register window
   * - ``test_loop_float_closed``, ``test_loop_model_closed``
     - the independent floating-point loop (``acg_indep.loop_float``) against loop theory and
       truth, then the model beside it on the same accumulator-level signals
       (``dv/env/loop/loop_channel.py``): pull-in, the Bp Tm edge, the long integration, aiding
       across re-bases, a data-bit change during the PLL pull-in, an inverted front end, the
       false-lock correction
   * - ``test_lock_model``
     - the unit page's typed logarithm tables; values worked by hand: the phase-lock counting
       convention, filter values, restarts, prompt shift, C/N0 blocks, cut blocks, smoothing and
       code lock, a small energy search, code symbol timing and symbols, the false-lock
       decision and correction sign, interrupt coalescing, register resets, rules and commands
   * - ``test_lock_float``, ``test_lock_vs_float``
     - ``acg_indep.lock_float``, a floating-point restatement of the thesis's detectors
       (phase lock, narrowband-wideband C/N0, energy search, demodulation, a residual-frequency
       search) that imports nothing from the model, and the signal's truth
       (``dv/env/lock/lock_signal.py``): C/N0 within 1 dB at 30 to 45 dB-Hz after one second,
       the edge at all 20 offsets, the symbols, lock states on a locked signal, noise and a
       quadrature phase, the false lock on the 25 Hz sideband (an expected failure of the
       unit page's detector below about 45 dB-Hz, :doc:`known_issues`)
   * - ``test_quantize``
     - port codes worked by hand
   * - ``test_snap_records``
     - header, data and trailer bytes assembled with ``struct`` from the formats table (both
       stored widths); framing worked by hand: full and short records, an overrun inside a
       beat, early ends at record boundaries and before the first sample, an abort, refusals,
       the strobe start's rounding and refusals, the arm and past checks, SNAP_STATUS
   * - ``test_acq_vs_slow``
     - ``slow_acq.py``, a scalar re-derivation of the acquisition dwell that imports nothing
       from the model: correlator samples, coherent values of every interval, final map, peaks,
       floor, detection, replica end and period start, map records in its own dump order;
       both section arrangements, every rate, bypass, BOC, one-bit data, P of 1 and 2, both
       configurations, and the saturations with the widths narrowed in both
   * - ``test_acq_peak_position``
     - a floating-point signal placed by the hypothesis formula is found at its (g, h, b),
       for one and several codes, LFSR and memory codes, BOC, every rate
   * - ``test_acq_descriptor``, ``test_acq_records``
     - field positions typed from the formats tables and records assembled with ``struct``;
       each check and their order; the ring's slot size
   * - ``test_acq_job``, ``test_acq_queue``
     - every status from a scenario built for it; the handover start index checked against
       the signal's own code phase; confirmation tolerances; dispatch orders worked by hand
   * - ``test_signal_correlation_peak``
     - three C/A satellites in noise, quantized and passed through the front end: an FFT
       search finds each at its injected code phase and Doppler; the lane started on one
       satellite's injected NCO values shows its prompt peak, the half-chip and two-chip
       fingers in proportion, the energy in I and the data-bit sign changes

Run them from the repository root with
``.venv/bin/python -m pytest -p no:cacheprovider dv/model/tests -q``
(about five seconds). A planted fault in each of rounding, table indexing, BOC, the A short
cycle, the wrap counter, the status edge, the record layout, the blanking window, tap spacing,
per-group saturation, the partial flag, the secondary index and the loop override was caught by
at least one check.
