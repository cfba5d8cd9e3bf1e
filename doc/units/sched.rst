Channel scheduler (``acg_sched``)
=================================

One scheduler per correlator lane keeps the run state and the read pointer of the lane's
channels, executes the host channel commands, and grants lane slots earliest deadline first as
:doc:`../architecture` ("Channel scheduler", "Timing contract") specifies. A slot normally runs
one whole epoch of one channel: a channel is granted once the samples of its current epoch are
written (or once its slack falls below the urgency threshold), and the lane runs it to the
epoch boundary. Between slots a lane is idle and can be gated.

Files:

* ``rtl/sched/acg_sched.sv``: top of the unit: band inputs and time base, the two per-lane
  RAMs, the slot-end path, the grant check and grant register, events, power hooks.
* ``rtl/sched/acg_sched_chan.sv``: per-channel control flops (run state, in flight, loop gate,
  key and its flags), one generate block per local channel.
* ``rtl/sched/acg_sched_key.sv``: band sample-period measurement and the key pipeline.
* ``rtl/sched/acg_sched_pick.sv``: the per-band selection trees and the winner register.
* ``rtl/sched/acg_sched_min_tree.sv``: registered minimum tree on modular keys.
* ``rtl/sched/acg_sched_cmd.sv``: channel command engine.
* ``rtl/sched/acg_sched_cmd_arb.sv``: command arbiter in front of each scheduler, instantiated
  by ``acg_top``.

Lane assignment
---------------

Channel ``c`` runs on lane ``c mod num_lanes`` at local index ``k = c / num_lanes``; ``NCL =
num_channels / num_lanes`` local channels per lane (handset 64, wearable 8). The assignment is
fixed; the hardware does not balance it. The load of a lane is the sum over its running
channels of ``(band sample rate / lane_samples)`` groups per second, one group per core cycle.
Software places channels so that every lane carries half of each rate class: at the handset's
tracking-capacity target (64 channels at 20.46 Msps and 64 at 4.092 Msps) the even channels
carry 32 of each, and so do the odd ones, which loads each lane to
``32 * (20.46 + 4.092) / 8 / 409.2 = 24.0 %`` of its cycles plus the per-slot overhead. An
unbalanced set (all 64 channels at 20.46 Msps on even channel numbers) loads lane 0 to 40.0 %
and lane 1 to 8.0 %; faster bands or more channels of a rate on one lane pass 50 % although the
sum over the lanes does not. ``LANE_LOAD[l]`` (below) shows the load of each lane while it
runs, so software can see an unbalanced placement before a channel overruns.

Parameters and ports
--------------------

The ports are those of :doc:`../interfaces`. Beyond the command, RAM-command, slot and band
ports:

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``loop_upd_valid_i``, ``loop_upd_i : loop_upd_t``
     - in
     - a loop update stored in the lane's loop shadow (``loop_upd_stored_o`` of the lane with
       the loop engine's ``upd_o[l]``), for the loop gate
   * - ``ho_pool_i[NCL]``
     - in
     - handover pool bit of each local channel (``ho_pool_o[l]`` of ``acg_acq``)
   * - ``mcode_loaded_i[mcode_slots]``
     - in
     - memory-code slot s written since reset (register file)
   * - ``slot_granted_o``
     - out
     - one-cycle pulse per grant taken by the lane (registered), for ``LANE_SLOTS[l]``
   * - ``drain_i``
     - in
     - level, power control: no slot that begins a new epoch is granted; START and HANDOVER
       are refused (``host_cmd_refused_o``); SHADOW, READ and STOP execute
   * - ``parked_o``
     - out
     - registered level: no slot granted or in flight, no grant being checked, the slot-end
       path idle, and every channel in ``ChanStarting`` or ``ChanRunning`` at an epoch
       boundary (its next slot would open an epoch)
   * - ``park_stop_i``
     - in
     - one-cycle pulse: every channel in ``ChanStarting`` or ``ChanRunning`` goes to
       ``ChanQuiesced`` (stopped, stop cause quiesce); no overrun event is raised

Parameters: ``Cfg``; the struct types of the ports; ``LaneIdx`` (the lane served);
``TreeLevelsPerStage`` (comparator levels between registers in the selection trees, 2).

Constants of the unit (``L = lane_samples``, ``R = 8*sbuf_words - SbufGuardSamples``: handset
65,280, wearable 16,128):

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``SlotGroupsMax``
     - 4,096 (package, ``SlotGroupsWidth`` = 13)
     - longest slot; a 1 ms epoch at 20.46 Msps is 2,558 groups of eight samples
   * - ``SlotGroupsMin``
     - 16 (package)
     - shortest slot the scheduler grants (a slot may end earlier at a boundary or overrun)
   * - ``UrgentSamples``
     - ``8*sbuf_words / 4`` (handset 16,384, wearable 4,096)
     - urgency threshold: a channel with fewer than this many samples of slack before its
       oldest unread sample is overwritten is granted whatever else holds it back
   * - ``NeedMax``
     - ``min(SlotGroupsMax, (R - UrgentSamples) / L)`` (handset 4,096, wearable 3,008)
     - most groups a channel waits for
   * - ``KeyWidth``, ``KeyUnit``
     - 16 bits, 256 core cycles
     - EDF key: a time in a free-running counter of ``KeyUnit`` core cycles, modulo
       ``2^16`` (half range 2^15 units = 8.39 M cycles = 20.5 ms)
   * - ``KeyAheadMax``
     - 2^14 units (10.25 ms)
     - farthest a new key lies ahead of the present
   * - ``KeyAgeMax``
     - 2^13 units (5.1 ms)
     - oldest a waiting key is kept (ageing sweep, below)
   * - ``PeriodFracBits``
     - 10
     - band sample period in core cycles with 10 fractional bits (19 bits)
   * - ``EpochLenWidth``
     - 20
     - epoch length and epoch progress in samples, saturating

Per-channel state
-----------------

Control state in flops (reset to the values given), one set per local channel in
``acg_sched_chan``:

.. list-table::
   :header-rows: 1

   * - state
     - bits
     - meaning
   * - ``state``
     - 3
     - ``chan_state_e`` (``ChanIdle``)
   * - ``in_flight``
     - 1
     - a slot is granted and its slot end has not been written back: set when the grant is
       loaded into the grant register, cleared the cycle after its ``slot_done`` (0)
   * - ``stop_pend``, ``stop_quiesce``
     - 2
     - a STOP (or ``park_stop_i``, with ``stop_quiesce``) met a slot in flight: the channel
       becomes ``ChanIdle`` (``ChanQuiesced``) at that slot's end (0)
   * - ``lost_pend``
     - 1
     - the channel's band stopped or restarted while a slot was in flight (0)
   * - ``band``
     - 1
     - band read by the channel, from START (0)
   * - loop gate
     - 7
     - ``loop_closed``, ``at_bnd`` (the next slot opens an epoch), ``have_cur``,
       ``have_next``, three low bits of the epoch index (0)
   * - ``late_valid``
     - 1
     - the late-update count in the RAM is valid; cleared by START, set by the first late grant
       (0)
   * - ``key``
     - 16
     - EDF key (no reset: read only while ``key_valid``)
   * - ``key_valid``, ``rekey``, ``keying``
     - 3
     - the key is computed; a new key is requested; the channel is in the key pipeline (0)

Datapath state in two RAMs per lane behind ``acg_ram_2p`` (``NCL`` words; the handset's
64-word RAMs map to ASAP7 register-file macros, the wearable's 8-word ones to flops, see
:doc:`../integration`):

.. list-table::
   :header-rows: 1

   * - RAM, field
     - bits
     - meaning
   * - pointer RAM ``next_idx``
     - 48
     - first sample of the channel's next slot
   * - pointer RAM ``need``
     - 13
     - groups the channel waits for before its next slot (``SlotGroupsMin`` .. ``NeedMax``)
   * - pointer RAM ``ep_acc``
     - 20
     - samples read so far in the current epoch
   * - pointer RAM ``ep_len``
     - 20
     - length of the channel's last whole epoch in samples (saturating)
   * - pointer RAM ``bnd_seen``, ``len_known``
     - 2
     - the current epoch began at a boundary (it is whole); ``ep_len`` holds a whole epoch
   * - late RAM ``late_count``
     - 32
     - late loop updates granted since START (saturating; reads 0 while ``late_valid`` is clear)

Each RAM has one read and one write port. Pointer RAM reads, in priority order: the slot end
(in its arrival cycle, never delayed), the READ command, the grant check, the key pipeline; the
read not served waits a cycle. Pointer RAM writes: the slot end (one cycle after its arrival,
never delayed), then a START's initial values (held in a pending register until the port is
free). The late RAM is read with the pointer RAM by the grant check and by READ, and written
only by a late grant. No loop searches either RAM: every access names one channel.

Run state of a channel
----------------------

.. list-table::
   :header-rows: 1

   * - from
     - event
     - to
   * - ``ChanIdle``, ``ChanOverrun``, ``ChanCfgError``, ``ChanQuiesced``
     - START with a legal configuration, at the channel RAM handshake, its band not stopped or
       restarted since the check
     - ``ChanStarting``
   * - the same
     - START with an illegal configuration
     - ``ChanCfgError`` (configuration-error event, answered as done)
   * - the same
     - START whose band stopped or started between its check and its RAM handshake
     - unchanged; the command is refused (``host_cmd_refused_o``: CHAN_CMD_STATUS "refused")
   * - ``ChanStarting``
     - its first grant is loaded (``first = 1``)
     - ``ChanRunning``
   * - ``ChanRunning``
     - ``slot_done`` with ``overrun`` / ``cfg_error``
     - ``ChanOverrun`` / ``ChanCfgError`` (event)
   * - ``ChanStarting`` or ``ChanRunning``, no slot in flight
     - its band stops; for ``ChanRunning`` also its band starts again
     - ``ChanOverrun`` at once (overrun event)
   * - ``ChanStarting`` or ``ChanRunning``, a slot in flight
     - the same band stop or start
     - ``lost_pend``; at that slot's end ``ChanOverrun`` (overrun event) whatever the slot
       reports, unless a STOP (``ChanIdle``), a quiesce stop or ``cfg_error`` is pending
   * - any, no slot in flight
     - STOP
     - ``ChanIdle`` at once
   * - ``ChanRunning`` with a slot in flight
     - STOP
     - ``ChanIdle`` at that slot's end (``stop_pend``)
   * - ``ChanStarting`` or ``ChanRunning``, no slot in flight
     - ``park_stop_i``
     - ``ChanQuiesced`` at once, no event
   * - ``ChanRunning`` with a slot in flight
     - ``park_stop_i``
     - ``ChanQuiesced`` at that slot's end (``stop_quiesce``); an overrun that slot reports
       still raises its event

``ChanQuiesced`` (``chan_state_e`` value 5) is a stopped state like ``ChanIdle``; the host reads
it in CHAN_STATE and restarts the channel with START after the quiesce.

Band stop and restart
   A band stop or start is seen one cycle after ``band_run_q`` moves (``band_prev_q`` holds the
   previous value). A channel of that band that has read its stream (``ChanRunning``), or was
   started on it (``ChanStarting``, stop only), must not continue on the next run, whose
   ``wr_idx`` restarts at 0: it enters ``ChanOverrun`` with the overrun event, at once or, with a
   slot in flight, at that slot's end (``lost_pend``). A STOP or a configuration error in the
   same cycle wins. A channel started while its band is stopped stays ``ChanStarting`` and
   starts on the next run (its key is computed again at the band start).

START racing a band stop
   Each band has a 2-bit run count, incremented at every stop and every start of the band as
   seen above. The command engine copies the count of the command's band in the check cycle of
   a START or HANDOVER. At the channel RAM handshake the START takes effect only if the count is
   unchanged and no stop or start of the band is seen in that cycle; otherwise the command is
   refused and the channel keeps its stopped state, so a START checked on one run never runs on
   the next run's time base. (Two bits tell a change apart as long as fewer than four band
   edges fall between the check and the handshake; the handshake follows the check by the
   channel RAM's start latency, far shorter than two band runs, which need a register write
   each.)

Epoch slots and readiness
-------------------------

A slot runs from ``next_idx`` for ``max_groups`` groups or to the channel's epoch boundary,
whichever comes first (the lane ends it at the boundary, :doc:`lane`). The scheduler grants a
channel when ``need`` groups are written beyond its ``next_idx``, with

* ``rem = len_known ? max(ep_len - ep_acc, 0) : 0`` samples left in the epoch by the last
  whole epoch's length,
* ``need = clamp(ceil((rem + margin) / L), SlotGroupsMin, NeedMax)``, ``margin = L + ep_len /
  256`` (one group and 0.4 % of the epoch, for the code rate moving between epochs).

So a channel that knows its epoch length is granted once its epoch's samples (and the margin)
are written, and its slot runs to the boundary. The epoch length is measured, not computed
from the configuration (which would need a divide): at every slot end the slot's length
``slot_done.next_idx - next_idx`` is added to ``ep_acc``; at a slot end with ``epoch_closed``
the sum is the epoch's length, kept in ``ep_len`` if the epoch began at a boundary
(``bnd_seen``), and ``ep_acc`` restarts. After a START, the first (partial) epoch and the first
whole epoch are therefore run in slots of ``SlotGroupsMin`` groups or more (as many as are
written), and from the second boundary on every epoch is one slot (two when it is longer than
``NeedMax`` groups or the estimate fell short of the boundary: the remainder is then granted at
``SlotGroupsMin``). A grant gives ``max_groups = min(groups written, SlotGroupsMax)``, at least
``need``.

Urgency
   A channel whose loop gate is closed (below) waits for ``NeedLate = (R - UrgentSamples) / L``
   groups instead of ``need``: it is granted late only when its slack before overwrite falls
   below ``UrgentSamples``. An epoch longer than ``NeedMax`` groups is granted when its slack
   falls to that threshold too, since ``NeedMax`` groups is where the two meet.

Drain
   While ``drain_i`` is high a channel whose next slot opens an epoch (``at_bnd``) takes no
   part in the selection; a channel in the middle of an epoch is granted as usual, so every
   open epoch completes and the lane reaches ``parked_o``.

Earliest-deadline-first key and time base
-----------------------------------------

The key of a channel is its epoch deadline in core-clock time: the time at which the samples
it waits for (``need`` groups beyond ``next_idx``, or ``NeedLate`` with a closed gate) are
written, that is when its current epoch ends. It is a common time for both bands: each band's
sample count is converted with that band's own sample period, so ports on different clocks or
decimations compare correctly. Among the channels that take part, the one with the earliest
key is granted once the key is due (``key <= now``); ties go to the lower local channel index.
The timing contract's own deadlines (the loop update for ``B_{e+2}``, the overwrite of the
oldest unread sample) lie a fixed amount of channel time after this epoch end, so granting in
order of epoch end grants in order of those deadlines for channels of equal epoch time.

Time base
   ``now`` counts core cycles from reset; keys use ``now / KeyUnit`` modulo ``2^KeyWidth``.

Band sample period
   ``acg_sched_key`` measures each running band's sample period ``P[b]`` as the core cycles
   between two crossings of a multiple of 1,024 samples by ``wr_idx`` (so ``P`` is in cycles
   per sample with ``PeriodFracBits`` = 10, 19 bits, saturating for bands below about 0.8
   Msps). Until the first measurement of a run, ``P[b] = 5 * D[b] * 1024`` (five core cycles
   per port sample: the specification's 81.84 MHz sample clock and 409.2 MHz core clock) from
   ``band_decim_i``.

Key computation (``acg_sched_key``)
   A channel is (re)keyed when it is requested (``rekey`` set by a slot end, a START, the loop
   update that opens its gate, the start of its band, or a grant check that found its samples
   not yet written). One request is taken per cycle (the lowest local index), when the
   pointer RAM read port is free, through a five-stage pipeline:

   #. pick and RAM read (``keying`` set, ``rekey`` cleared);
   #. ``ready_idx = next_idx + need * L`` (``NeedLate`` with the gate closed), 48-bit add;
   #. ``dist = ready_idx - wr_idx[band]``, 48-bit subtract, clamped to 0 .. 2^17 - 1;
   #. ``dist * P[band]`` (17 x 18 bits), shifted right by 10 + 8 and clamped to
      ``KeyAheadMax``;
   #. ``key = now + that`` (at least one unit ahead when ``dist > 0``), written with
      ``key_valid``; ``keying`` cleared.

   A key only orders the channels: the grant check (below) reads the exact state, so an
   estimate that is early costs a re-key, never a wrong grant.

Ageing sweep
   A waiting key that has fallen more than ``KeyAgeMax`` behind ``now`` is moved up to ``now -
   KeyAgeMax``, one channel per cycle in turn (a shared 16-bit compare), so every key that
   takes part lies within ``[now - KeyAgeMax - NCL units, now + KeyAheadMax]``, less than half
   the key range, and the modular comparisons below are exact. Such a channel has waited past
   its due time by 5 ms (for example through a long ``drain_i``); it keeps the earliest keys.

Selection and grant pipeline
----------------------------

A channel takes part in the selection when it is ``ChanStarting`` or ``ChanRunning``, has no
slot in flight, no stop pending, its band running, ``key_valid`` and neither ``rekey`` nor
``keying``, is not being checked, and not (``drain_i`` and ``at_bnd``). There is no per-channel
arithmetic: the flops above and the key are all a channel contributes.

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - registers
   * - trees (``acg_sched_pick``)
     - per band, ``log2(NCL)`` levels of modular compare-and-select over the channels of the
       band (``a`` before ``b`` when ``(a - b) mod 2^16`` has its top bit set); registers after
       every second level and at the root
     - band winner: valid, index, key
   * - C (two bands only)
     - the earlier of the two band winners' keys (the lower index on a tie)
     - winner: valid, index, key
   * - W
     - load the winner register when the winner is due (``(now - key) mod 2^16`` top bit
       clear), still takes part in the selection in this cycle and no other winner is being
       checked
     - winner one-hot and index; the channel is masked from the selection
   * - R
     - pointer and late RAM read of the winner (waits while a slot end or READ has the port)
     - RAM outputs
   * - A
     - ``avail = wr_idx[band] - next_idx``, 48-bit subtract
     - ``avail`` groups (saturated to 2^13), negative flag, ``need`` or ``NeedLate``
   * - G
     - grant when not negative and ``avail >= need`` and the channel still takes part
       (ignoring the mask of its own check), once the grant register is empty or being taken
       and no command is in ``CmdCheck``; request a re-key when not ready; release the
       channel as it stands when it no longer takes part. A late grant (gate closed) writes
       ``late_count + 1`` (or 1 when ``late_valid`` is clear). The winner's flops are updated
       the cycle after (``in_flight``), and the mask is released then
     - grant register: ``slot_grant_t``

The decision a tree delivers was taken on the selection inputs of its latency before (3 cycles
handset, 2 wearable, plus C). The W stage takes it only if the named channel still takes part,
so a channel granted, stopped or masked since then is never loaded; a channel that joined since
then takes part in the next decision. No decision is dropped and waited for: a decision that W
does not take is simply followed by the next one, one cycle later. Only one winner is checked at
a time (W to G, 4 cycles), which bounds grants to one per 4 cycles; with epoch slots a lane
takes a few thousand grants per second per channel set, and the lane's running slot (at least
``SlotGroupsMin`` = 16 groups) always outlasts the check of the next one.

Grant register and lane prefetch
   The grant register holds one grant until the lane takes it (valid/ready).
   ``slot_grant_o.chan`` is the global channel, ``first`` is set for the first slot after
   START, ``start_idx = next_idx`` and ``max_groups = min(avail, SlotGroupsMax)``.

Slot-end path
   ``slot_done`` (a pulse, at most one per cycle) reads the channel's pointer RAM word in its
   arrival cycle (S0), and the run state and loop gate change in that cycle. S1 takes the slot's
   length from the low 20 bits of the two read indices, S2 adds it to ``ep_acc`` (or closes the
   epoch), and S3 computes ``need`` and writes the new word, three cycles after the arrival; in
   that cycle ``in_flight`` is cleared and a re-key is requested (if the channel still runs).
   The path takes one slot end per cycle; commands wait for it in ``CmdCheck`` (below).

Load and grant rate
   At the handset's target (64 channels at 20.46 Msps and 64 at 4.092 Msps, 1 ms epochs, 32 of
   each per lane) a lane serves 64 epochs per millisecond, one slot each once the epoch length
   is known: 64,000 slots per second per lane instead of about 6.1 million, 2,558 or 512 groups
   long. The lane is busy ``32 * (2558 + 512) / 409,200 = 24.0 %`` of its cycles (plus a few
   cycles per slot), in runs of 2,558 or 512 consecutive cycles, with the rest idle.

Loop gate
---------

Unchanged in function. START takes ``loop_closed``; ``loop_upd_t.target_epoch`` is the index of
the epoch whose opening boundary the update is for (the update from epoch e has ``target_epoch
= e + 2``).

* At START: ``epoch = 0``, ``at_bnd = 1`` and ``have_cur = have_next = 1``.
* At a slot end: ``at_bnd = epoch_closed``; when an epoch closed, ``epoch`` increments,
  ``have_cur = have_next``, ``have_next = 0``.
* At an accepted loop update (after the slot end of the same cycle): if the low three bits of
  ``target_epoch`` equal ``epoch``, ``have_cur = 1``; if they equal ``epoch + 1``, ``have_next =
  1``; otherwise it is stale and ignored. An update that opens a closed gate of a channel with no
  slot in flight requests a re-key (its key moves from the urgency time to its epoch end).
* The gate is closed when ``loop_closed and at_bnd and !have_cur``. A closed gate waits for
  ``NeedLate`` groups; a grant with the gate closed counts one late update (late RAM, read as
  ``READBACK[9]``, cleared by START).

Ordering the gate relies on: the update computed from epoch e reaches the scheduler after the
slot end that closed epoch e and, in normal operation, long before epoch e + 2's samples are
written (one epoch later); the stale-run rule of :doc:`chanram` keeps updates of an earlier run
away.

Channel commands (``acg_sched_cmd``)
------------------------------------

One command at a time; ``host_cmd_ready_o`` is high only in ``CmdIdle``. The command is
registered at its transfer. The command port serves the host and the acquisition handover
through the arbiter below.

.. list-table::
   :header-rows: 1

   * - state
     - action
     - next
   * - ``CmdIdle``
     - take a command
     - ``CmdCheck``
   * - ``CmdCheck``
     - check it against the channel's state and act (below), in the first cycle in which
       nothing holds the command (its check cycle). START, HANDOVER, STOP and READ are held
       while a slot end of the lane is in the slot-end path or a START's word is not yet
       written; a START or HANDOVER of a channel in a stopped state also while the channel is
       in the key pipeline; SHADOW is never held. No command waits for the grant check. A READ
       reads the pointer and late RAMs in its check cycle (the one read before it in priority,
       a slot end's, holds the check). No grant is loaded while a command is in ``CmdCheck``,
       so only the ``M`` channels of the lane in flight in its first cycle can bring a slot
       end: the command leaves ``CmdCheck`` within ``4 M + 6`` cycles (four cycles of the
       slot-end path per slot end, one for a START's word, four of the key pipeline after a
       channel stops)
     - ``CmdIdle``, ``CmdRam`` or ``CmdStopWait``
   * - ``CmdRam``
     - offer ``ChanRamStart``, ``ChanRamShadow`` or ``ChanRamRead``; at the handshake a START
       makes the channel ``ChanStarting``, or is refused after a band edge (above)
     - ``CmdIdle`` (done or refused), ``CmdReadback`` (READ)
   * - ``CmdReadback``
     - wait for ``ram_rdback_valid_i``; store ``readback_t`` = {current state, ``next_idx``,
       late-update count, context summary}
     - ``CmdIdle`` (done with ``readback_valid_o``)
   * - ``CmdStopWait``
     - wait for the slot end that clears ``in_flight``
     - ``CmdIdle`` (done)

Rules checked in ``CmdCheck``:

* START: refused while ``drain_i`` is high, and unless the channel is ``ChanIdle``,
  ``ChanOverrun``, ``ChanCfgError`` or ``ChanQuiesced``. Then the configuration rules of
  :doc:`../architecture` and the start-value ranges of :doc:`../formats` (``code_len >= 2``,
  ``epoch_periods >= 1``, ``code_rate <= CodeRateMax``, ``profile < num_profiles``, ``band <
  num_bands``; LFSR lengths in 2..14 or, for a memory code, ``mcode_slot < mcode_slots``, the
  slot loaded since reset, ``code_len <= 4096``; ``code_chip < code_len``, ``period_idx <
  epoch_periods``, ``sec_len <= 128``, ``sec_idx < sec_len`` when ``sec_len >= 2``). A failed
  check puts the channel in ``ChanCfgError``, raises ``evt_cfg_error_o`` and answers done; the
  channel RAM is not written.
* HANDOVER (``ChanCmdHandover``): the START above in every respect, and also refused when the
  channel's ``ho_pool_i`` bit is clear in the check cycle (the race rules with the host are those
  of the arbiter below).
* STOP: always accepted, also while draining. Answered in the next cycle, or at the slot end.
* SHADOW: refused unless the channel is ``ChanStarting`` or ``ChanRunning``, and refused when the
  staged ``code_rate`` exceeds ``CodeRateMax`` or the profile is beyond ``num_profiles``.
* READ: always accepted.
* Any other operation is refused.

Answers are one-cycle pulses, registered, one cycle after the command took effect, so
``chan_state_o`` already shows the new state in the cycle of the pulse.

A command and a grant check of the same channel: the grant check waits in G for the command's
check cycle, and in the next cycle it releases the channel if the command made it leave the
selection. A STOP of a channel with no slot in flight makes it ``ChanIdle`` before any grant
can load it; a grant loaded before the STOP's check cycle has made the channel in flight, so
the STOP ends it at that slot's end (``CmdStopWait``). A START of a starting or running channel
is refused at once, whatever the grant check holds. A START of a stopped channel never meets a
grant of that channel (it does not take part in the selection), and it waits for a key still
in the pipeline, which would otherwise make it take part with its earlier run's pointer word.

Command arbiter (``acg_sched_cmd_arb``)
---------------------------------------

``acg_top`` puts one arbiter between the register file and each scheduler, with two
requesters of ``host_cmd_t`` (valid/ready): the host (``acg_regs`` ``host_cmd_*[l]``) and the
handover (``acg_acq`` ``ho_cmd_*[l]``).

* While no command is in flight, the port is offered the host command when one is valid, else
  the handover command. An offer not yet taken is held (requester and payload).
* From the transfer until the scheduler's done or refused pulse the command is in flight:
  nothing else is offered and neither requester sees ready.
* The answer goes to the requester recorded at the transfer; the other sees no pulse.
* The offer is combinational from the requesters; the next command can be offered in the cycle
  after an answer.

Assertions in the arbiter: requesters' valid held and payload stable (assumed), the host never
sends ``ChanCmdHandover`` and the handover sends nothing else (assumed), the scheduler answers
only a command in flight, once; the port's valid held and payload stable, nothing offered while
in flight, a waiting host command offered first, answers one-hot and to the owner only. Cover
points: both requesters waiting, a handover waiting when a host command ends, a refused
handover.

First-slot grant for the handover latency
   ``acg_top`` taps the lane's grant handshake (``slot_grant_o.first`` and ``chan`` at the
   transfer) into ``grant_first_i`` / ``grant_chan_i`` of ``acg_acq``.

Power hooks
-----------

``drain_i``, ``parked_o`` and ``park_stop_i`` are the scheduler's part of the Q-Channel quiesce
("completes open epochs and parks the lanes"); ``acg_top`` connects them to power control.

* The intended order: raise ``drain_i``; wait for ``parked_o`` of every lane (every open epoch
  has been run to its boundary and written back); pulse ``park_stop_i`` to stop the channels
  (``ChanQuiesced``), or lower ``drain_i`` to resume them where they stand.
* ``parked_o`` is registered from: grant register empty, no winner in the check, no channel
  in flight, the slot-end path idle, and ``at_bnd`` for every channel in ``ChanStarting`` or
  ``ChanRunning``. It can fall again only when ``drain_i`` falls or a command changes a channel
  (STOP never makes it fall).
* ``park_stop_i`` with a slot in flight (outside the intended order) stops that channel at its
  slot end, as a STOP does.
* With no channel running ``parked_o`` is high whether or not ``drain_i`` is.

Lane load register
------------------

``LANE_LOAD[l]`` (``0x06030 + 4 l``, read-only, :doc:`../registers`) holds the number of cycles
lane ``l`` was busy (``lane_busy_i`` of the register file, the lane's ``busy_o``) in the last
completed window of 65,536 core cycles: 0 .. 65,536, so the load in percent is the value /
655.36. It is measured continuously from reset, independently of ``PERF_CTRL``, and read
through ``acg_regs_perf``.

Events and status
-----------------

``evt_overrun_o`` pulses one cycle after a ``slot_done`` with ``overrun`` or a stop by a band
edge; ``evt_cfg_error_o`` after a ``slot_done`` with ``cfg_error`` or a START refused for its
configuration. ``chan_state_o[k]`` is the state register.

Choices where the specification is silent
-----------------------------------------

* The epoch length is measured from the slot ends, not derived from the configuration, so it
  follows the code rate as the loop moves it; the first two epochs after a START run in short
  slots.
* The key is the time of the channel's epoch end (the time its work is complete in the
  buffer), not a later deadline; for channels of equal epoch time the orders are the same.
* ``UrgentSamples`` is a quarter of the buffer; the late-update rule of the timing contract
  ("slack below one slot of its band") is read with that threshold.
* A START refused after a band edge leaves the channel RAM written with the START's values
  (the channel is not running, so they are never used) and the channel in its stopped state.
* ``ChanQuiesced`` is a new stopped state, so that software can tell a quiesce stop from a host
  STOP after the quiesce.
* The configuration fields a channel does not use are not checked, as the lane does; a start
  index not yet written waits; a start index older than the buffer holds is granted at once and
  the lane's first read reports the overrun.

Assertions
----------

Handshake stability of ``slot_grant`` and ``ram_cmd``; no grant to a channel in flight and no
slot end from a channel without one (assumed of the lane); slot ends and loop updates from this
lane's channels only; a slot end never moves ``next_idx`` backwards (assumed); one-hot winner;
the winner takes part in the selection when loaded; the grant covers at least ``need`` groups and
at most ``SlotGroupsMax``; STOP never meets a grant or a slot end of the same channel; legal run
and command states; exactly one answer per command; ``parked_o`` only with nothing in flight;
``park_stop_i`` only while parked (cover, not assumed). In ``acg_sched_min_tree``
(``winner_is_minimum``): no entry that took part in the decision's cycle was before the winner
in modular order, or equal with a lower index.

Waits between the command engine and the grant check: in ``acg_sched_cmd`` (``check_decides``,
``check_bounded``) a command in ``CmdCheck`` decides in the first cycle nothing holds it, and at
the latest in its cycle ``4 M + 5`` (``M`` channels in flight in its first cycle, cycle 0); in
``acg_sched_grant`` (``decide_block_bounded``, ``read_wait_bounded``) G waits for command checks
at most ``4 NCL + 6`` cycles in a row, and R waits for the read port at most ``2 NCL + 2``
cycles (slot-end arrivals, at most one per channel in flight as no grant is loaded meanwhile,
and READ reads, one per command, at least four cycles apart).

Checks run
----------

On the rebuilt unit (commits ``d3f019b`` and ``4a3a003``, then after taking in the register
description from main): ``make lint`` (Verilator ``-Wall`` and slang ``-Wextra`` on both
configurations, Verible format and lint, the generated register files) and ``make elab``
(Yosys: no latch, loop or multiple driver) in both configurations; the unit tests
``sched_*`` in both configurations against the scheduler's reference model, written
separately from this page (``dv/env/sched``); at the wearable top ``top_open_loop_wearable``,
``top_closed_loop_wearable`` and the ``top_regs_*wearable*`` tests; at the handset top
``top_acq_handover`` (ACQ_HO_LATENCY 27 cycles against one epoch plus 200); the lane and
sample-buffer unit tests of the wearable configuration for the wider ``SlotGroupsWidth``.
Results are in :doc:`../known_issues` where a test fails.

On the command check's wait rule of "Channel commands" and its assertions (commits ``45ca485``
and ``7e0d65d``): ``make lint`` and ``make elab``; the unit tests ``sched_*`` in both
configurations (27 passed); at the handset top ``top_acq_handover`` (ACQ_HO_LATENCY 27
cycles), ``top_acq_race_directed``, ``top_acq_race_random``, ``top_open_loop_handset`` and
``top_closed_loop_2bit``. None of these tests places a command in the cycles of its channel's
grant check, the case the rule decides (:doc:`../known_issues`). Not run on it: the wearable
top tests, synthesis.

Measured in ``sched_full_rate`` (handset lane, 64 channels at the tracking-capacity load,
three 1 ms epochs, lane model of the unit harness): 9,982 slots in 1,227,600 cycles, the lane
model busy 24.0 % (the page's figure), no overrun, worst lag 0.031 epoch; the first two epochs
of each channel run in short slots (above), so the slot count per epoch falls from the third
epoch on. ``sched_unbalanced`` (wearable): eight 20.46 Msps channels on one lane, 16 slots
over its window, lane busy 10.07 % (10.00 % by the page plus the per-slot overhead).

Synthesis (``make synth UNIT=acg_sched``, one lane's scheduler, ASAP7, slow corner):

.. list-table::
   :header-rows: 1

   * - configuration
     - before the rebuild (commit ``c324b6b``)
     - rebuilt (commit ``d3f019b``)
   * - wearable
     - 14,795 cells, 2,055 flops, 2,002.0 um^2, +1,014.6 ps
     - 18,470 cells, 3,095 flops, 2,593.2 um^2, +871.5 ps
   * - handset
     - 110,214 cells, 11,835 flops, 14,293.0 um^2, +846.6 ps
     - 52,874 cells, 7,180 flops, 7,422.4 um^2 (458.6 um^2 of it in RAM macros), +492.3 ps

So for the handset, of the figures of the design review (about 23,700 flops and 214,000 cells
for the two schedulers), one scheduler falls from 11,835 to 7,180 flops and from 110,214 to
52,874 cells; for the wearable (eight channels) the fixed pipelines outweigh the saving
(:doc:`../known_issues`). The worst path of the rebuilt handset unit leaves +492.3 ps at the
core clock. Not run: formal proofs, coverage, layout, the handset top-level tests other than
``top_acq_handover``.
