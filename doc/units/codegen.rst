Code generator (``acg_codegen``)
================================

The code generator produces, for one lane group of ``L = lane_samples`` samples per cycle, the
replica bit of every sample and the finger-function value of every finger at every sample, as
:doc:`../architecture` ("Code generator") defines them. It holds the code NCO, the dual-LFSR
Gold generator, the memory-code RAM of its lane, the BOC(1,1) and secondary-code signs, the
16-position replica delay line and the finger-function combiner. It sits inside the lane
pipeline (stages F, C1 and C2 of :doc:`lane`) and has a fixed latency of three cycles.

Files: ``rtl/codegen/acg_codegen_pkg.sv`` (state type, widths, LFSR step function),
``rtl/codegen/acg_codegen.sv`` (top of the unit: slot preparation and stage C1, the chip
values and replica bits), ``rtl/codegen/acg_codegen_nco.sv`` (stage F: code NCO, period end,
epoch boundary, LFSR jump), ``rtl/codegen/acg_codegen_mcode.sv`` (memory-code RAM and head
chips), ``rtl/codegen/acg_codegen_fingers.sv`` (stage C2: delay line and finger functions),
``rtl/codegen/acg_codegen_seek.sv`` (LFSR start-state search used by the channel state RAM at
a channel start, :doc:`chanram`).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - meaning
   * - ``Cfg``
     - ``acg_pkg::acg_cfg_t``; uses ``lane_samples`` (L), ``num_fingers`` (NF),
       ``mcode_slots``
   * - ``mcode_wr_t``
     - type from ``ACG_TYPEDEF_CORE(Cfg)``: memory-code write (slot, word, 32 chips)

Ports
-----

All ports are in the core clock domain. ``code_nco_t`` is ``acg_codegen_pkg::code_nco_t``;
``HistoryBits`` = 60 (``acg_codegen_pkg``); ``CutWidth`` = ``$clog2(L+1)``.

.. code-block:: text

   clk_i                                      core clock
   rst_ni                                     asynchronous reset, active low

   -- memory-code host write (valid/ready)
   mcode_wr_valid_i                           write 32 chips
   mcode_wr_ready_o                           always 1: the RAM write port is dedicated
   mcode_wr_i          : mcode_wr_t           slot, word (32 chips), chips (bit i = chip 32w+i)

   -- slot preparation (valid/ready)
   prep_valid_i                               next slot's code configuration and start state
   prep_ready_o                               no prepared slot is waiting or being prepared
   prep_cfg_i          : chan_cfg_t           code fields: code_src, mcode_slot, code_len,
                                              lfsr_*, boc_en, sec_len, sec_code, epoch_periods
   prep_code_rate_i    : logic [31:0]         code rate in force (<= CodeRateMax)
   prep_fingers_i      : finger_func_t [NF]   finger functions of the profile in force
   prep_tap_spacing_i  : logic [1:0]          delay-line tap spacing - 1
   prep_state_i        : code_nco_t           code state at the slot's first sample
   prep_history_i      : logic [59:0]         replica bits before it, bit i = sample n0-1-i
   next_ready_o                               a prepared slot can start (step_first_i)

   -- step, stage F (one lane group per cycle, no back-pressure)
   step_valid_i                               a lane group enters stage F this cycle
   step_first_i                               it is the first group of the prepared slot
   step_null_i                                the group is not processed (overrun, error):
                                              the phase holds and every sample is masked
   step_cut_o                                 combinational: the epoch boundary falls inside
                                              this group or right after it
   step_cut_samples_o  : logic [CutWidth-1:0] with step_cut_o: samples before the boundary,
                                              1..L (L: the next group starts the new epoch)
   state_o             : code_nco_t           registered: code state of the sample after the
                                              last stepped group (after a cut: the boundary
                                              sample, chip 0 of the new period)

   -- output, three cycles after the step
   out_valid_o                                a stepped group leaves stage C2
   out_mask_o          : logic [L-1:0]        samples of the group that belong to the epoch
   out_replica_o       : logic [L-1:0]        r(n) of each sample, 1 = minus (masked: 0)
   out_finger_o        : logic signed [NF-1:0][L-1:0][4:0]
                                              F_f(n) of finger f at sample k, -8..8
                                              (masked samples: 0)
   out_history_o       : logic [59:0]         replica bits of the 60 samples before the first
                                              sample not yet consumed (after the masked-out
                                              samples of a cut group: before the boundary)

Sample k of a group is the k-th oldest (k = 0 the first). ``out_finger_o[f][k]`` and the bits of
``out_mask_o`` / ``out_replica_o`` are indexed the same way.

Code state ``code_nco_t``
-------------------------

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - chip
     - 14
     - chip index of the sample, ``0 <= chip < code_len``
   * - frac
     - 32
     - chip fraction, 2^-32 chip
   * - lfsr_a, lfsr_b
     - 14, 14
     - LFSR states that give the chip ``chip`` (bit k-1 = stage k); don't care for a
       memory code
   * - lfsr_a_count
     - 14
     - chips since the last reload of register A (``chip`` when ``lfsr_a_short`` = 0)
   * - sec_idx
     - 7
     - secondary-code chip of the current code period
   * - period_idx
     - 8
     - code period within the epoch

Behaviour
---------

Preparation
   ``prep_valid_i`` with ``prep_ready_o`` loads the next slot. Two cycles later the prepared set
   (chip-rate multiples ``k*R`` for k = 1..L, the first LFSR states of a period, the memory-code
   head chips, the epoch period limit) is complete and ``next_ready_o`` rises. A prepared slot
   starts with ``step_valid_i && step_first_i``: that group already uses the prepared state and
   words; ``next_ready_o`` falls and ``prep_ready_o`` rises in the next cycle. Preparation of
   one slot overlaps the stepping of the current one; a new slot's group may follow the
   current slot's last group in the next cycle.

Stepping
   Each step advances the code phase by L samples: sample k of the group has phase
   ``P(n0) + k*R``. A period end within the group reloads the LFSRs, increments ``sec_idx``
   (modulo ``sec_len``) and ``period_idx``; the period end that makes ``period_idx`` return to 0
   is the epoch boundary: ``step_cut_o`` is raised, samples from the boundary on are masked, and
   the state becomes the boundary sample's state. After a cut the next step must be the first
   step of a new prepared slot (asserted). A null step (``step_null_i``) passes a fully masked
   group and leaves the state as it was. The lane decides the other slot ends (group count,
   overrun); the state after the last step is on ``state_o`` in the next cycle.

Chips
   The generator covers the chips of one group: at most ``ChipAdvMax`` chips advance per
   group (5 at L = 8, 3 at L = 4) and at most ``ChipAdvMax + 1`` distinct chips are used. The
   LFSR registers jump by up to ``ChipAdvMax`` steps per cycle. A memory code is read from two
   banks (even and odd 32-chip words) so that the two words holding the group's chips come in
   one access; the chips after a period end come from the slot's head chips (flops written
   with word 0 of the slot).

Short codes
   A code of ``code_len >= CodeLenMin`` = 6 chips has at most one period end within a group.
   A shorter code (2 to 5 chips) can have up to three (two at L = 4). The NCO forms the
   offsets of every period start within the group (``period_start[m]``, the next period start
   plus the multiple ``m * code_len`` prepared with the slot, one 3-bit add each, in parallel)
   and counts per sample how many period starts lie at or before its chip. It registers that count
   per sample together with the secondary-code chip after 0 to 3 period ends (a chain of increments
   modulo ``sec_len`` that depends only on registers), so that stage C1 looks up the code bit of
   each sample. The epoch boundary is the period end ``m`` for which ``period_idx + m`` reaches
   ``epoch_periods - 1``. Every chip of such a code lies within the first five chips of a
   period, so the chips after a period start come from the prepared initial states (or the
   memory-code head chips) for any short code.

Register-A reloads
   Register A restarts from its initial state every ``lfsr_a_short`` chips counted from the
   period start. An interval of ``CodeLenMin`` chips or more reloads at most once within a
   group, at the offset ``reload_a_at`` that follows from the chips counted since the last
   reload; a shorter interval (1 to 5 chips) can reload several times. The NCO marks every
   restart point among the offsets 1 .. ``ChipAdvMax`` of the group: a period start restarts
   both registers; register A also restarts at ``reload_a_at`` and every ``lfsr_a_short`` chips
   after it within the current period, and every ``lfsr_a_short`` chips after each period start
   within later periods. A chip, and the state for the next group, is taken from the latest restart
   point at or before it (its prepared initial state, that many chips in), else from the LFSR
   jump. The restart points are compares of small offset differences with the multiples
   ``m * lfsr_a_short`` prepared with the slot; they depend only on registers and run in
   parallel with the phase adds.

Limits of this implementation
   A memory code needs ``code_len <= 4096`` (a slot's size); the lane refuses a longer one
   with ``cfg_error`` (see :doc:`lane`).

Delay line and finger functions
   Tap j of sample n is ``r(n - j*S)``, S = ``tap_spacing + 1``, from the group's replica bits
   and the 60-bit history. ``F_f(n) = sum_j w_fj * (1 - 2 r(n - j*S))`` is formed by a balanced
   adder tree over the 16 taps; with at most four nonzero weights (the register file refuses
   more) the result is within -8..8.

Memory-code writes
   The write port is always ready: a write of word w of slot s goes to bank ``w mod 2`` at
   address ``s*64 + w/2``; a write of word 0 also updates the slot's head chips. A write to a
   slot that a running channel uses gives undefined chips for that channel only.

Latency
   Step in cycle t; ``state_o`` valid in t+1; ``out_*`` valid in t+3. The RAM read of a
   memory code is issued in the step cycle from the group's first chip.

Timing
   Stage F is the longest: a 35-bit add of the fraction and a registered multiple ``k*R`` per
   sample, a 3-bit compare of each chip offset with the period end (from a 14-bit subtract of
   registers, in parallel), the boundary select and the state multiplexers. Because the chip
   offsets never decrease within a group, the samples after the boundary form a thermometer
   code; the boundary sample is found by a one-hot select (two gate levels, asserted one-hot)
   and its phase and ``step_cut_samples_o`` are OR-ed from it, with no adder after the phase
   add. The estimate is about 2.1 ns of the 2.444 ns period at the slow corner (see
   :doc:`lane`, "Why each stage meets 409.2 MHz"). The LFSR jump of up to five steps is twenty
   XOR levels in parallel with the add. C1 (64-to-1 and 6-to-1 chip selects) and C2 (a 4:1
   tap multiplexer and a four-level tree of 5-bit adders) are well inside a cycle.

Assertions
   Preparation valid known and its payload stable until ready; a first step only from a
   prepared set; a plain step only after a slot started; prepared code rate within
   ``CodeRateMax``; the prepared set stable until its first group reached C2; after a cut the
   next step is a first step; the chip window holds the group; the chip within the period; the
   boundary select one-hot; the masked samples a prefix of the group; memory-code write and read
   slots within ``mcode_slots``; the start-state search started only when idle, with stable
   inputs, never past its target.

What was run
------------

``make test TESTS='codegen_*' BUILD=build/lane JOBS=2``: the 14 code generator tests of
``dv/tests/codegen`` (GPS L1 C/A, GPS L5, Galileo E5a, BOC and secondary codes, finger
functions, memory codes, random configurations; both configurations) pass against the
reference model; the lane tests (:doc:`lane`) exercise the generator inside the lane, short
codes of 2 to 5 chips included (``lane_short_code``). Register-A reload intervals below 6
chips are not reached by the suite's random configurations yet. ``make lint-handset
lint-wearable`` and ``make elab`` are clean with ``acg_top`` as top; Verible format and lint
are clean. Not run: synthesis and timing, coverage. The highest chip rate per sample and its
reason are in :doc:`lane`, "Highest chip rate per sample".
