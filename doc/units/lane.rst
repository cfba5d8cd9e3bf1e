Correlator lane (``acg_lane``)
==============================

The lane is the rearranged correlator of :doc:`../architecture` ("Correlator lane"): code
wipe-off first, pre-integration over windows of ``N = preint_samples`` samples, then carrier
mixing at the decimated rate by a mixer bank shared by the fingers, and per-finger
accumulation. It runs one channel at a time for a slot granted by its scheduler, processes one
lane group of ``L = lane_samples`` samples per cycle, and contains the code generator
(:doc:`codegen`) and the channel state RAM (:doc:`chanram`).

Files: ``rtl/lane/acg_lane_pkg.sv`` (context layout and widths), ``rtl/lane/acg_lane.sv``
(top of the unit), ``rtl/lane/acg_lane_slot.sv`` (slot control, context prefetch, sample
fetch and window frames: stage F), ``rtl/lane/acg_lane_apply.sv`` (the shadows applied at an
epoch start and the configuration check of a prefetched slot), ``rtl/lane/acg_lane_carrier.sv``
(carrier NCO and the window accounting of the carrier phase, in stage F),
``rtl/lane/acg_lane_mac.sv`` (stages W and P, the window centre phase),
``rtl/lane/acg_lane_mix.sv`` (the shared mixer bank and the accumulators: stages M and A),
``rtl/lane/acg_lane_wb.sv`` (slot record, context store, epoch output, slot done).

Parameters and ports
--------------------

The ports are those of :doc:`../interfaces` ("Correlator lane"): ``Cfg`` and the struct types
of ``ACG_TYPEDEF_CORE(Cfg)`` as type parameters. ``loop_upd_ready_o`` and
``mcode_wr_ready_o`` are always 1; ``busy_o`` is high in every cycle in which a group, a pad
cycle or a mixer step of a window is in stages F to A. Latency from the last cycle of a slot's
last window frame in stage F (its last group, or the last pad cycle) to the write-back of the
slot: ``6 + W`` cycles, W = N / L (7 with one-group windows); ``slot_done`` and the epoch
output follow one cycle later.

The configuration fields the arithmetic uses: ``lane_samples`` L (4 or 8),
``preint_samples`` N (``N = L * W`` with W a power of two from 1 to ``num_fingers``; handset
N = 16, W = 2; wearable N = 16, W = 4), ``num_fingers`` NF, ``sbuf_comp_bits`` B. The mixer
bank has ``NM = NF / W`` complex mixers (four real products each): handset 4 (16 real
multipliers, against 64 for a mixer per finger and sub-group of four samples), wearable 1 (4
real multipliers, against 16).

Block diagram
-------------

::

   slot_grant --> acg_lane_slot: prefetch (grant, load, apply, prepare) ---> rd_req (per band)
                   |        ^  ld_*                |  cg_prep_*
                   |        |                      v
                   |    acg_chanram <--- loop_upd  acg_codegen  <--- mcode_wr
                   |     (cfg, ctx, host,          F: code NCO | C1: chips, replica
                   |      loop, acc RAMs) <-- ram_cmd          | C2: delay line, F_f(n)
                   |        ^  st_*, acc_*         |
   rd_rsp -------> F: sample fetch, carrier NCO, --+--> acg_lane_mac: W -> P (window sums)
                      window frames                                        |
                                                    acg_lane_mix: M (NM mixers, W steps) -> A
                                                                           |
                                   acg_lane_wb: slot records, context and accumulator store,
                                   epoch-output FIFO ---> epoch_out, slot_done

Window frames
-------------

Stage F streams a slot as a sequence of window frames of exactly W cycles, counted from the
slot start; every slot starts at a window start (:doc:`../architecture`, "Groups and
pre-integration windows", and "Slots and context prefetch" below). Frame cycle ``j`` carries
lane group ``j`` of the window. A window that ends early, at the epoch boundary (the cut group)
or at a group whose status is not ``SbufOk``, is the slot's last; the rest of its frame is
padded: stage F takes no group for ``W - 1 - j`` cycles (``j`` the frame cycle of that group),
and the next slot starts after the pad. A slot whose configuration is refused passes its one
null group in a frame of its own, padded the same way. The window closes in the frame's last
cycle. Hence two windows close at least W cycles apart, and the mixer bank, which takes W
cycles per window, never has two windows to mix at once. The pad costs at most ``W - 1``
cycles per epoch of a channel (one per millisecond epoch on the handset, three on the
wearable); slots that end at their group count end on a frame boundary and need none.

Pipeline
--------

One lane group (or pad cycle) enters stage F per cycle; every later stage takes one per cycle
and never stalls. A group carries a small tag (valid, pad, slot record, channel; first frame,
frame end and last of its slot) through all stages.

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
     - registers at its end
   * - F (fetch and align)
     - lane, code generator
     - take the group of the active slot from the band's response buffer (drop responses of an
       aborted burst by tag); check its status; code NCO: phase of every sample
       ``frac + k*R`` (one 35-bit add per sample from prepared multiples), chip offsets,
       period end, epoch boundary and cut position, next code state (LFSR jump of up to five
       steps selected by the chip advance); carrier NCO: ``theta + k*rate`` for the cut and
       the group end, whole-cycle count; frame cycle, window start phase ``theta(n0)``
       (the group-start phase at frame cycle 0), samples of the window so far; slot end
       decision (cut, group count, overrun), the abort of the read burst and the pad count
     - samples, tag, per-sample chip offset, BOC bit and count of period ends before it,
       secondary-code chips after each period end, LFSR chips of every offset, mask, live NCO
       states; for a window's last group: ``theta(n0)``, the window's sample count M and the
       carrier rate
   * - C1 (chips; window centre)
     - code generator, lane
     - chip values of the up to six chips of the group, secondary-code signs, replica bit of
       every sample; in the lane, the window centre phase
       ``theta_c = theta(n0) + q*rate + r*floor(rate/2)`` (q = (M-1) >> 1 of ``log2(N) - 1``
       bits, r = (M-1) & 1: a sum of ``theta(n0)`` and up to four shifted copies of the rate
       at N = 16, 32 bits wide)
     - replica bits, mask, samples, tag, table index ``theta_c[31:26]``
   * - C2 (delay line, finger functions)
     - code generator
     - the 16 taps of every sample from the replica bits and the 60-bit history; finger
       function of every finger at every sample (16-term balanced adder tree); new history
     - ``F_f(n)`` (5 bits) per finger and sample, history, samples, tag, table index
   * - W (code wipe-off)
     - lane
     - ``F_f(n) * s(n)`` for I and Q, every finger and sample; masked samples and the groups
       of a refused slot give 0
     - products (``B + 3`` bits), tag, table index
   * - P (pre-integration)
     - lane
     - window sum ``u_f = (first group of the window ? 0 : u_f) + sum of the group's L
       products`` for every finger, I and Q; at the frame end the completed sums and the table
       values ``COS[k]``, ``SIN[k]`` of the window go to the mixer buffer; for the first window
       of a slot that continues an epoch, the read of its accumulators from the channel state
       RAM
     - window sums (``B + 3 + log2(N)`` bits: 12 at B = 5, N = 16), mixer buffer, table
       values
   * - M (carrier mixing; W steps)
     - lane
     - in the j-th cycle after the frame end (j = 0 .. W-1), the NM mixers take fingers
       ``j*NM .. j*NM + NM - 1`` of the buffer: ``m_I = u_I c + u_Q s``,
       ``m_Q = u_Q c - u_I s``; the accumulator RAM output of the slot's first window is
       registered
     - ``m`` of NM fingers (``B + 3 + log2(N) + 7`` bits: 19), stored accumulators
   * - A (accumulation)
     - lane
     - for the NM fingers of the step: ``acc = sat(base + m)`` to +-(2^31 - 1), exact before
       the saturation; sticky overflow. For the slot's first window the base is the stored
       accumulators registered in M (zero when the slot opens an epoch), else the finger's
       accumulator
     - accumulators, overflow flag; after the last step of the slot's last window, the
       write-back tag
   * - WB (write-back)
     - lane
     - after the last step of the slot's last window: store the context and the
       accumulators, push the epoch output when the slot closed an epoch, report
       ``slot_done``
     - epoch output FIFO (two entries)

The requirements name five stages (fetch and align, code wipe-off, pre-integration, carrier
mixing, accumulation): these are F, W, P, M and A. The code generator adds C1 and C2 between F
and W: at 409.2 MHz the chip generation and the 16-tap finger functions each fill a cycle after
the F-stage phase adders. Each stage holds at most one carry-propagate add or one multiply on
its critical path (a mixer's two small products and their sum form one multiplier tree).

Why each stage meets 409.2 MHz
------------------------------

The core period is 2.444 ns. The figures below use the project's planning figures for the ASAP7
slow corner (a 32-bit add about 1.1 ns, a 16 x 16 multiply about 1.5 ns) plus
about 0.1 ns per multiplexer or gate level and 0.2 ns of flop overhead; they are design
estimates, the synthesized slack is in "What was run".

.. list-table::
   :header-rows: 1

   * - stage
     - longest path
     - estimate
   * - F
     - slot-start multiplexer, 35-bit add ``frac + k*R`` (the multiples ``k*R`` are
       registered at preparation, so no multiply is left), 3-bit compare of the chip offset
       with the period end (the period end comes from a 14-bit subtract of registers, in
       parallel with the add), thermometer-to-one-hot boundary select (two gate levels, no
       adder), 9:1 AND-OR select of the boundary phase, hold multiplexer. The carrier NCO
       (36-bit add ``theta + k*rate`` from registered multiples, then the same boundary
       select) runs in parallel, and the slot-end decision (``last``) is one gate after the cut.
       The window accounting registers the frame cycle, the cut position and the window start
       phase; the centre phase is left to C1.
     - about 2.1 ns; the critical path of the lane
   * - C1
     - 64-to-1 chip select from the memory-code word pair (or the LFSR chips registered in F),
       the 6-to-1 chip select per sample and three XORs; in parallel the window centre phase:
       the 5-bit sample count ``M = j*L + adv`` and ``M - 1``, the selection of the shifted
       rates, a four-level carry-save tree and one 32-bit add
     - about 1.9 ns (the centre phase)
   * - C2
     - 4:1 tap-spacing multiplexer, weight negation and a 16-term tree of 5-bit adds (four
       levels of 5-bit adders, each a ripple of 5 bits)
     - about 1.5 ns
   * - W
     - 5 x 5-bit signed multiply per finger and sample
     - under 1 ns
   * - P
     - sum of L 8-bit products and the 12-bit window sum (a carry-save tree of up to nine
       terms and one 12-bit add); table lookup in parallel
     - about 1.3 ns
   * - M
     - the finger select of the step (a W:1 multiplexer), two 12 x 7-bit products and their
       19-bit sum as one carry-save tree and one 19-bit carry-propagate add
     - about 1.5 ns
   * - A
     - the finger's base multiplexer (previous value, registered stored value, zero), a
       33-bit sum, the saturation test on the top bits and the clamp multiplexer
     - about 1.6 ns
   * - WB
     - record select, context fields and the epoch-output FIFO write (no arithmetic but the
       epoch index increment, a 32-bit increment)
     - about 1.2 ns

The code-state search at a channel start (``acg_codegen_seek``: a 14-bit subtract, compare and
an eight-step LFSR jump of four XOR levels per step) runs outside the pipeline and is also about
2 ns.

Highest chip rate per sample
----------------------------

The code rate must not exceed ``CodeRateMax`` = 0.625 chip per sample, the specification's
limit (:doc:`../architecture`, "Code NCO"). It follows from the code generator's chip window:
a lane group of L samples with ``R <= 0.625`` touches at most ``floor(1 + (L-1)*0.625)`` + 1
distinct chips (6 at L = 8, 3 at L = 4) and advances at most ``ChipAdvMax`` = 5 chips (3 at
L = 4). Stage F therefore needs an LFSR jump of at most five steps (five chained feedback
evaluations, twenty XOR levels), a memory-code word pair of 64 chips always holds the group's
window, and stage C1 selects among six chips per sample. The rate also keeps at least 1.6
samples per chip, which BOC(1,1) needs for its half-chip subcarrier (E1 at 4.092 Msps runs at
0.25) and which covers GPS L5 and Galileo E5a at 20.46 Msps (0.5) with room for code Doppler and
lower band rates. A higher rate would need a longer LFSR jump and a wider chip select in one
cycle. A shadow or loop update above the limit is clamped to it when applied (a START above it
is refused by the scheduler).

Channel context layout
----------------------

``acg_lane_pkg::lane_ctx_t``, 396 bits, one word of the context RAM of :doc:`chanram`
(bit 0 the least significant); the accumulators are a separate word
``{overflow, Q[NF-1:0], I[NF-1:0]}`` of the accumulator RAM.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [395:392]
     - run generation of the channel (``chan_gen_t``), written by the START, kept by every store
   * - [391:378]
     - code chip of the next sample
   * - [377:346]
     - code fraction
   * - [345:332], [331:318]
     - LFSR A and B states giving that chip
   * - [317:304]
     - chips since the last register-A reload
   * - [303:297]
     - secondary-code chip
   * - [296:289]
     - code period within the epoch
   * - [288:229]
     - replica history: bit i = replica bit of the sample i + 1 before the next sample
   * - [228:197]
     - carrier phase
   * - [196:165]
     - whole carrier cycles
   * - [164:133]
     - code rate in force
   * - [132:101]
     - carrier rate in force
   * - [100:98]
     - finger-function profile in force
   * - [97:96]
     - tap spacing minus one
   * - [95:64]
     - epoch index of the open epoch
   * - [63:16]
     - first sample of the open epoch (the time tag)
   * - [15:0]
     - flags of the open epoch so far (``epoch_flags_t``)

There is no pre-integration residue: slots end only at window boundaries (slot group count),
at an overrun (which stops the channel) or at the epoch boundary, where the rest of the cut
group belongs to the next epoch and is read again as the first group of the next slot.


Slots and context prefetch
--------------------------

The lane works on two slots at once: the running slot in stage F and the prepared next one. The
prefetch of the next slot runs while the current one streams, in ``acg_lane_slot``:

#. Grant: accepted when no slot is waiting (``PendIdle``), that is from the cycle after the
   previous prepared slot started.
#. Load (``PendLoad``, one cycle): the channel state RAM reads the configuration, context, host
   shadow and loop shadow of the channel and samples its flags.
#. Apply (``PendApply``, one cycle): at an epoch start the shadows are applied as the timing
   contract says (below), the configuration is checked, the finger functions of the profile in
   force are selected, and everything is registered.
#. Prepare (``PendPrep``): the code generator takes the next slot's set (its prepared constants
   are registered on a separate bank, so the running slot is not disturbed) and the read burst
   is requested on the channel's band; both in any order. The burst, and the slot, has
   ``G = floor(max_groups / W) * W`` groups: a whole number of windows (``max_groups`` of 17
   runs 16 groups at W = 2; the rest is read by the channel's next slot, from the
   ``next_idx`` that ``slot_done`` reports). The lane requires ``max_groups >= W`` (asserted
   on every grant); the scheduler's ``SlotGroupsMin`` = 16 is at least W in every
   configuration (checked at elaboration).
#. Ready (``PendReady``): the slot starts in the cycle after the running slot's last frame
   cycle (its last group, or the last cycle of the pad after a cut or overrun window), or at
   once when none runs, when its slot record is free and the epoch-output FIFO has room for
   every slot in flight.

The sample-buffer port accepts a second burst while the first runs and the lane keeps one
skid buffer per band: the first group of the next burst waits there, and responses of other
tags (an aborted burst) are dropped. A prepared slot's first group therefore enters stage F in
the cycle after the previous slot's last group, and every stage after F takes one group per
cycle with no stall: consecutive slots of different channels follow each other without an idle
arithmetic cycle, as long as each slot is at least as long as the prefetch (four cycles plus
the read port's start-up latency) and the pipeline (``7 + W`` cycles, 9 on the handset and 11
on the wearable, because at most two slot records are in flight). The scheduler's ``SlotGroupsMin``
= 16 makes that the normal case; a slot cut short by an epoch boundary may leave idle cycles, and a
window ended early leaves its pad (stage F idle, the mixer busy; ``busy_o`` stays high).

Slot ends
   The slot ends at the epoch boundary (the group is cut, the rest of the burst is aborted and
   its responses dropped by tag), at a group whose status is not ``SbufOk`` (nothing of that
   group is used; the open window closes with the samples before it, and the channel's epoch
   is emitted with the ``overrun`` flag), or after its G groups. The first two end the window
   early and pad its frame (see "Window frames"). A slot whose configuration is refused requests no
   samples, passes one null group through the pipeline (nothing is accumulated or stored) and
   reports ``cfg_error`` with ``next_idx`` equal to its start index.

Configuration check
   At the Apply step the lane refuses (``cfg_error``, nothing runs, nothing is stored) a
   channel with ``code_len < 2``, ``epoch_periods = 0``, for a dual-LFSR code a register
   length outside 2..14, for a memory code a slot beyond ``mcode_slots`` or
   ``code_len > 4096``, a band beyond ``num_bands``, a profile beyond ``num_profiles``,
   ``sec_len > 128``, or a context whose code chip, period index or secondary-code chip lies
   outside its range. The scheduler refuses the same configurations at START; the lane's check
   keeps a corrupted context from running.

Write-back
   When the last mixer step of the slot's last window leaves stage A, ``acg_lane_wb`` stores
   the context (for a closed
   epoch: epoch index plus one, the boundary as the new epoch start, cleared flags, the
   epoch-open mark), stores the accumulators of a continued epoch, pushes the epoch output of a
   closed or overrun epoch and reports ``slot_done`` in the next cycle. The next slot of the
   same channel can only be granted after that report, so its load always sees the stored
   context.

Epoch boundary and timing contract
----------------------------------

* The code generator raises the cut at the first sample of the period that completes
  ``epoch_periods`` periods; the group's samples from there on are masked and the code and
  carrier state are taken at the boundary sample.
* ``epoch_out_t`` carries the channel and its band, the channel's run generation (``gen``,
  from the context of the slot), epoch index, first sample (time tag) and end index, flags, the
  code and carrier NCO state at the end index, the NCO words used and the accumulators.
* ``loop_upd_stored_o`` is the channel state RAM's pulse for a loop update it stored (one of
  the channel's current run, :doc:`chanram`, "Run generation"); ``acg_top`` gives it to the
  scheduler's loop gate.
* Shadows are applied only when a slot opens an epoch, in this order: a pending host commit (all
  four fields, flag ``shadow_host``), else nothing at the boundary right after one where a host
  commit applied (``ld_host_prev_o`` of :doc:`chanram`: the loop update for it is stale,
  :doc:`loop`, "Stale updates"), else a loop-shadow entry whose target epoch is the epoch
  being opened (code and carrier rate, flag ``shadow_loop``), else, for a ``loop_closed``
  channel from epoch 2 on, the flag ``late_update`` (the scheduler counts late updates). An
  update that arrives after its boundary never matches a later epoch index and is discarded.
  The resolution of a commit on the boundary cycle is in :doc:`chanram`.
* Time tags are strictly increasing per channel between two starts (assertion
  ``time_tag_monotonic`` in ``acg_lane``).

Assertions
----------

Parameter checks at elaboration in every module. Handshakes: grant, read request, code
generator preparation and epoch output stable until accepted; one-hot read-request valids;
known valids; burst length equal to the slot's group count; a slot starts only on a free slot
record; the epoch FIFO always has room when written; at most one slot in flight per channel; a
closed epoch holds at least one sample; the code generator output aligned with stage W; the
stored accumulators known when read; time tags monotonic per channel; every grant at least one
window (``max_groups >= W``); no group taken during a pad; a window frame ends on a group or a
pad cycle; the mixer bank free when a window closes; a window never longer than N samples;
``|F_f(n)| <= 8`` for every finger value the code generator delivers; a slot load only of a
channel that no busy slot record holds. Cover point: two slots in consecutive cycles of stage
F.

What was run
------------

On the rearranged correlator (windows of ``preint_samples`` samples, the shared mixer bank),
commit ``98e4d16`` on its branch after a merge of main, with the reference model and tests
rewritten from this page and the architecture page by another engineer:

* ``dv/run_tests.py 'lane_*' 'codegen_*'`` (lane harness ``dv/tb/lane/acg_tb_lane.sv`` and code
  generator harness, both configurations): the 46 tests pass. Lane: ``single``,
  ``interleaved``, ``shadow_same_cycle``, ``partial_start``, ``back_to_back``, ``overrun``,
  ``short_code``, ``loop_update``, ``loop_update_early``, ``stale_update``, ``late_update``,
  ``restart_closed``, ``overrun_restart``, ``preint_loss``, each with its wearable variant
  ``_w``, and ``saturation``, ``saturation_neg``; every epoch bit-exact against the model.
  ``lane_preint_loss`` prints ``FIGURE lane_preint_loss 0.218 dB target <=0.29`` (handset)
  and ``0.223 dB`` (wearable). The code generator's 16 tests pass (see
  :doc:`codegen`).
* ``make lint-handset lint-wearable``, ``make lint-format lint-style`` and ``make elab``:
  clean.
* ``make synth CONFIG=wearable UNIT=acg_lane``: before and after in :doc:`../integration`
  ("Synthesis"); after, 96,799 cells, 16,576 flops, worst setup slack +401.9 ps at the slow
  corner (the START's LFSR seek; the new blocks +628 to +830 ps). The handset lane was not
  synthesized.

* Top level, against the same model (RTL of ``98e4d16`` merged with main):
  ``top_open_loop_wearable``, ``top_closed_loop_wearable``, ``top_lock_wearable`` and
  ``top_main_scenario`` (handset, 76 records bit-exact, 658.9 s) pass; the last completed just
  after the branch landed.

Not run: coverage; the handset lane's synthesis; layout.
