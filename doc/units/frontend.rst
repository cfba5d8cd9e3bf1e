Front-end conditioner (``acg_frontend``)
========================================

The front end turns the RF sample ports into band sample words: per port, in the port's
sample clock, it unpacks, blanks, decimates, re-quantizes and packs the samples, keeps the AGC
histogram, the port sample count and the time capture; it crosses the words into the core
clock through an asynchronous FIFO; in the core clock it checks and applies the band enables
and writes each running band's words to its sample buffer (:doc:`sbuf`). The numeric contract
is :doc:`../architecture`, "Sample path"; the ports are those of :doc:`../interfaces`.

Files (``rtl/frontend/``):

.. list-table::
   :header-rows: 1

   * - file
     - clock
     - function
   * - ``acg_frontend.sv``
     - both
     - top of the unit: one conditioner, FIFO and status crossings per port (generate), band
       control, one band writer per band
   * - ``acg_fe_pkg.sv``
     - (package)
     - the words private to the unit: run message, status snapshot, histogram bank
   * - ``acg_fe_coef_pkg.sv``
     - (package)
     - filter coefficients, written by ``gen_fe_coef.py`` (see "Filter coefficients")
   * - ``acg_fe_port.sv``
     - sample
     - conditioner of one port: pin registers, port count, start tag, time capture, FIFO
       write, overflow and drop count, status snapshot
   * - ``acg_fe_blank.sv``
     - sample
     - unpacking to levels, raw histogram codes, pulse blanking and its count
   * - ``acg_fe_hist.sv``
     - sample
     - AGC histogram: working bank, completed bank, window sequence number
   * - ``acg_fe_fir.sv``
     - sample
     - polyphase decimating filter
   * - ``acg_fe_requant.sv``
     - sample
     - rounding (half to even) and symmetric saturation to ``sbuf_comp_bits``
   * - ``acg_fe_pack.sv``
     - sample
     - eight samples per word, start-of-stream marker
   * - ``acg_fe_port_stat.sv``
     - core
     - the ``fe_stat_t`` of one port: sticky bits with their W1C clears, the readable
       histogram bank and its sequence number
   * - ``acg_fe_ctrl.sv``
     - core
     - band enable with the configuration check, refusal, stop (enable, overflow, port
       reset), the run messages to the ports, the arming of the band writers
   * - ``acg_fe_band_wr.sv``
     - core
     - band writer: FIFO of the band's source port to the buffer's write port

Sample-clock pipeline
---------------------

One sample per sample-clock cycle (``rf_valid_i`` high) enters; every stage takes one per
cycle and none stalls. The sample clock is at most 81.84 MHz (12.2 ns); the longest stage is
the filter's multiply-accumulate: a coefficient multiplexer, a 10 x 5-bit signed product and
one 16-bit add per branch, well inside the period.

.. list-table::
   :header-rows: 1

   * - stage
     - module
     - work
     - latency
   * - pins
     - ``acg_fe_port``
     - register ``rf_valid_i``, ``rf_i_i``, ``rf_q_i``; count valid samples (48-bit port count)
     - 1
   * - unpack, blank
     - ``acg_fe_blank``
     - sign/magnitude to the level ``2m+1`` (format ``RfFmt2Bit`` takes magnitude bit
       ``B-2``, ``RfFmt4Bit`` bits [2:0]); trigger ``|I| >= thr`` or ``|Q| >= thr``; a
       down-counter loaded with ``W`` at every trigger blanks the W samples after it; blanked
       samples counted (32 bits, saturating)
     - 1
   * - histogram
     - ``acg_fe_hist``
     - beside the blanking stage, on the unblanked raw codes of the same sample
     - (status)
   * - filter
     - ``acg_fe_fir``
     - transposed polyphase form, four branches (see below); an output every D inputs
     - 1
   * - re-quantize
     - ``acg_fe_requant``
     - ``y = sat(rne(v / 2^s))``, clamp to ``+-(2^(b-1) - 1)``
     - 1
   * - pack
     - ``acg_fe_pack``
     - eight outputs per word, sample 0 the oldest; ``sos`` on the first word of a start
     - 1
   * - FIFO write
     - ``acg_fe_port``
     - one output register in front of the FIFO, held until the FIFO takes it
     - 1

A word is offered to the FIFO 6 sample cycles after the pin sample that completes it. The
FIFO crossing takes 3 to 4 core cycles (its pointer synchronizers have three flops, see
:doc:`../common_cells`, "Reset scheme of the crossing cells") and the band writer one more, so
the word reaches the buffer's write port 6 sample cycles plus 4 to 5 core cycles after that pin
sample.

Polyphase decimating filter
   For ``D >= 2`` the filter has ``N = 4D`` taps. Input ``n = Dq + p`` contributes
   ``h[Dj + D - 1 - p] x[n]`` to output ``q + j``, ``j = 0..3``: four accumulators per
   component hold the partial sums of outputs ``q .. q+3``. A phase counter ``r = D - 1 - p``
   counts down; at ``r = 0`` output ``q`` is complete and leaves, the partial sums move down by
   one and the fourth restarts from zero. The accumulators start from zero at every band start
   (``x[n] = 0`` for ``n < 0``). Per input sample and component: four coefficient reads, four
   products and four adds. ``D = 1`` uses the unit impulse (``v = 256 x``). The accumulator
   width holds the largest sum of tap magnitudes (292) times 15 plus sign: 14 bits.

Filter coefficients
   ``rtl/frontend/gen_fe_coef.py`` is the specification of the taps and writes both the RTL
   package ``acg_fe_coef_pkg.sv`` and the model's table ``dv/model/acg_model/fe_coef_table.py``
   (each file says so in its header). For each ``D >= 2``: a windowed sinc with cut-off at the
   output Nyquist frequency ``1/(2D)``, symmetric Hamming window, scaled to sum exactly 256,
   rounded half away from zero to 10-bit signed; the residual is removed one step at a time,
   each step moving by one both taps of the symmetric pair whose rounding error is largest in
   the needed direction (ties to the pair nearer the centre).
   ``python3 rtl/frontend/gen_fe_coef.py`` rewrites both files byte for byte.

Start tag and port count
   The port count counts every valid pin sample since the port reset, running or not; the
   count of a sample is the number of valid samples before it. At a band start the stream
   begins with the first sample taken after the port received the run message; the start tag
   is the port count of stream sample ``D - 1``, the newest input of band sample 0, so band
   sample k has the port count ``start_tag + D k`` for its newest input.

Time capture
   ``time_capture_i`` passes two ``acg_sync`` stages in each port's sample clock, then a
   rising-edge detect. If edge k of the sample clock is the first to sample the strobe high,
   the edge detect fires in the cycle after edge k + 1 and edge k + 2 stores the port count of
   that cycle: the number of valid pin samples presented at edges up to and including k (a
   metastable first stage moves this by at most one sample). The
   capture waits in the port until a status snapshot carries it to the core; a second strobe
   meanwhile keeps the first value and reports ``capture_lost``. In the core, ``captured`` is
   set with the value; a capture while ``captured`` is set keeps the first value and sets
   ``capture_lost``; the clear request clears both.

AGC histogram
   16 counters per component (4 on a 2-bit port; the other bins read 0), one shared
   incrementer per component, counting the raw codes of every stream sample before blanking.
   At the end of a window of ``2^(8+n)`` samples the counts including the window's last sample
   move to the completed bank tagged with the new sequence number, and the working bank
   restarts from zero. The completed bank crosses to the core through an ``acg_cdc_bundle``.
   While ``hist_hold`` is set the port keeps the bank it has not sent, so the readable bank in
   the core stays stable; windows keep counting and the sequence number in ``HIST_SEQ`` keeps
   following them (it comes with the status snapshots while the hold is in force). After the
   release the newest completed bank follows. Outside a hold every new sequence number arrives
   together with its bank, so the readable bank is always the one of window ``HIST_SEQ - 1``.

Crossings
---------

Per port (all through the common cells of :doc:`../common_cells`):

.. list-table::
   :header-rows: 1

   * - crossing
     - cell
     - content
   * - core -> sample
     - ``acg_cdc_bundle``
     - run message: run flag, a 2-bit run generation, the port's ``fe_cfg_t``
   * - sample -> core
     - ``acg_fifo_async``, 16 words
     - ``fe_word_t`` sample words
   * - sample -> core
     - ``acg_cdc_bundle``
     - status snapshot, offered continuously: running, overflow, generation, capture,
       blanking count, drop count, start tag, hold state, histogram sequence number
   * - sample -> core
     - ``acg_cdc_bundle``
     - completed histogram bank with its sequence number
   * - sample -> core
     - ``acg_cdc_clear`` pair
     - port reset report: one event in the core per reset of the port
   * - asynchronous -> sample
     - ``acg_sync``
     - ``time_capture_i``, and the histogram hold level

Port-to-band mapping and band control
-------------------------------------

``acg_fe_ctrl`` keeps, per band, the running state, the source port and the decimation factor,
and per port the wanted run state, generation and configuration.

* A rising ``BAND_CTRL.enable`` is checked against the source port's ``FE_CFG``: port index
  below ``num_ports``, a supported decimation code, histogram window code at most 12, no 4-bit
  format on a 2-bit port, and the port not feeding the other band. When both bands ask for the
  same port in one cycle the lower band wins. A refused enable changes nothing (the running
  band and its port are untouched) and pulses ``cfg_refused``; the register file keeps the
  sticky status.
* An accepted enable runs the band from the next cycle, copies ``FE_CFG`` and gives the port a
  new run generation. The port's wanted state is sent as one run message; messages coalesce
  while one is in flight, and every message restarts the port (pipeline, filter state,
  blanking, packing, start tag all restart from zero). Configuration written while the band
  runs therefore acts only at the next enable.
* Every accepted enable restarts the port. An enable accepted while a message is in flight
  leaves a restart pending for the port, and the next message is sent with the newest run
  generation and configuration, whatever the generation value: the two-bit generation returns to
  the value in flight after four enables, so it is never the test of whether a start is owed.
* The band writer is armed once the crossing has delivered the band's own start message and is
  idle again, with no restart pending. An armed writer drops words until the first word marked
  ``sos`` and then writes every word, so no word of an earlier run reaches the new stream.
* A falling enable stops the band; the port is sent a stop message.
* Any mapping of ports to bands is allowed (port p to band b), one port per band.

FIFO overflow
-------------

The core side takes a word whenever the band's writer runs (one per core cycle, against at most
10.23 M words/s from a port). A FIFO can fill only when the core clock is stopped or held in
reset. The port's output register then holds its word; when the next word completes while the
register is still full, that word and every later word of the run are dropped: the drop
counter increments per dropped word (32 bits, saturating), the port's overflow flag is set for
the run, and an assertion checks that every completed word is either written or counted as
dropped, never both or neither. In the core, the first overflow snapshot of the band's run
generation, taken while the port's message crossing is idle with no restart pending (a snapshot
taken before the port applied the last message always arrives before that), sets the sticky
``fifo_overflow`` (W1C) and stops the band with a one-cycle ``overflow_stop`` event; the words already in the FIFO are an unbroken prefix of the stream,
and the words after the first drop never reach the buffer. Re-enabling the band starts a new
stream with a new start tag (the port count goes on). Words of ports that feed no running band
are drained and discarded.

Port reset
----------

A reset of a port (``rf_rst_ni[p]``) while a band runs on it stops the band, as an overflow
does, with its own cause:

* The port's reset sets the request of the sample-side half of a pair of ``acg_cdc_clear``
  cells (``u_rst_rf``, ``u_rst_core``), held until the core side acknowledges, so a reset of any
  length is seen. The core-side half's ``clear_o`` rises ``2`` to ``3`` core edges after the
  reset asserts; its rising edge is the one-cycle ``port_rst`` event of the port (resets
  within one handshake, about two round trips of the two clocks, give one event).
* ``acg_fe_ctrl`` stops every running band of that port in the cycle of the event
  (``running`` falls the next cycle) and shows the cause for one cycle in ``band_evt_o.stop``
  (``BandStopPortReset``); the register file keeps it as ``BAND_STATUS[3]`` (W1C).
  ``band_evt_o.stop`` gives the cause of every stop of a running band for one cycle:
  ``BandStopDisable`` (the enable cleared), ``BandStopOverflow`` (also ``overflow_stop``),
  ``BandStopPortReset``; ``BandStopNone`` otherwise. A port reset in the cycle of an
  overflow report shows only the port reset; an enable accepted in that cycle runs.
* The band's channels stop with it through the schedulers' band-stop path (``ChanOverrun``
  with the overrun event and interrupt), as for an overflow stop.
* The port's crossings empty through their clear handshakes; the stop message the stop causes
  reaches the port once its reset is released. Re-enabling the band starts a new stream.

Quiesce stop
------------

``quiesce_stop_i`` (one-cycle pulse from power control, :doc:`pwr`) stops every running band
in the next cycle with the stop cause ``BandStopQuiesce`` (``band_stop_e``, BAND_STATUS bit 4),
as a disable would, but ``BAND_CTRL.enable`` stays set: like a band stopped by a FIFO overflow,
the band runs again only after software writes the enable 0 and then 1. A port reset, an
overflow stop or a disable of the same cycle is the cause shown instead. The conditioners on
the sample clocks are not stopped or gated: they keep counting port samples.

Interfaces and assumptions
--------------------------

* ``fe_cfg_i`` and ``band_ctrl_i`` are register levels; ``fe_clr_i`` carries one-cycle clear
  pulses and the hold level (synchronized into the sample clock in the port).
* ``band_evt_o[b].running`` drives the buffer's ``band_run_i``; ``band_decim_o[b]`` is the
  factor D of the running band (for the scheduler's weighted slack).
* A port reset while the core runs empties the FIFO (its clear handshake) and stops the band
  (see "Port reset"); the band must be re-enabled.
* ``test_mode_i`` goes to every crossing of the unit (clear handshakes bypassed in scan); the
  reset synchronizers are outside the unit.

Assertions
----------

Every module ends with parameter checks and concurrent assertions: known control inputs,
valid/ready stability of the FIFO, snapshot and histogram outputs and of the run messages,
word kept or dropped (never both), the drop counter, no word kept after the first drop of a
run, blanked samples exactly zero, saturation symmetric, histogram bins never wrapping, a port
feeding at most one running band, writes only from an armed writer of a running band, a port
reset stopping its band with the event and one cause shown, an accepted start always sent.

What was run
------------

After the port-reset stop, the pending restart and the crossing clear handshakes
(``dv/run_tests.py --jobs 2``, on a machine loaded to 10 to 35 runnable processes on 8 cores):

* Handset, with the earlier one-bit port-reset field of ``band_evt_t``: the 21 handset
  ``fe_*`` tests and ``fe_sb_fires`` pass (``fe_decim2`` to ``fe_decim6`` first ran out of their
  300 s wall-clock limit and passed when run again, in 7 to 8 s). With the final
  ``band_evt_t`` (stop cause): ``fe_port3_band1``, ``fe_bad_cfg``, ``fe_overflow``,
  ``fe_decim0``, ``fe_decim5``, ``fe_decim6``, ``fe_hist``, ``fe_time_capture`` pass; the others
  were not run again.
* Wearable, final RTL: the 14 ``fe_w_*`` tests pass, and the new ``fe_w_restart_burst`` passes.
* ``top_band_words_wearable``, ``top_reset_traffic_wearable`` and the new
  ``top_port_reset_wearable`` pass. Not run: the handset ``top_*`` tests.
* Verilator ``-Wall`` and slang ``-Wextra -Werror`` of ``acg_top`` (both configurations),
  Verible format and style, ``make elab`` (both configurations): clean.
* A four-bit ``band_evt_t`` made Verilator 5.052 fail in its timing pass (out of memory) on the
  wearable front-end harness built with public signals; the five-bit struct builds in 1.5 s.

The earlier runs:

* ``make test TESTS='fe_*' BUILD=build/fe JOBS=2``: the 31 front-end unit tests of
  ``dv/testlist.py`` (every decimation factor, both formats, rounding and saturation, blanking,
  sample gaps, histogram and hold, time capture, refused configurations, FIFO overflow and
  restart; handset and wearable) against the reference model, all passing.
* Verilator ``-Wall`` and slang ``-Wextra -Werror`` on the unit in both configurations,
  Verible format and style on every file of the unit: clean. Yosys elaboration of the unit
  (``read_slang``, ``proc``, ``check -assert``, no latch) in both configurations: clean.
* ``python3 rtl/frontend/gen_fe_coef.py`` reproduces both coefficient files exactly.
* ``make test TESTS='top_band_words_*' BUILD=build/fe JOBS=2`` (``acg_top`` with the front end
  and the buffers in place; the band words and ``WR_IDX`` against the model): passing on the
  wearable and the handset.
* Not run: synthesis and timing (the stage estimates above are design estimates), formal
  proofs, coverage.
