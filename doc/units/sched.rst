Channel scheduler (``acg_sched``)
=================================

One scheduler per correlator lane keeps the run state and the read pointer of the lane's
channels, executes the host channel commands, and grants lane slots earliest deadline first as
:doc:`../architecture` ("Channel scheduler", "Timing contract") specifies. Channel ``c`` runs on
lane ``c mod num_lanes`` at local index ``k = c / num_lanes``; ``NCL = num_channels /
num_lanes`` local channels per lane (handset 64, wearable 8).

Files: ``rtl/sched/acg_sched.sv`` (per-channel state, grant register, loop gate, events),
``rtl/sched/acg_sched_cmd.sv`` (channel command engine), ``rtl/sched/acg_sched_edf.sv``
(weighted-slack pipeline per channel), ``rtl/sched/acg_sched_min_tree.sv`` (registered
minimum tree), ``rtl/sched/acg_sched_cmd_arb.sv`` (the command arbiter in front of each
scheduler, instantiated by ``acg_top``).

Parameters and ports
--------------------

The ports are those of :doc:`../interfaces` plus these additions:

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``loop_upd_valid_i``, ``loop_upd_i : loop_upd_t``
     - in
     - a loop update stored in the lane's loop shadow: ``acg_top`` drives them from the lane's
       ``loop_upd_stored_o`` (the update handshake of this lane, less the updates of an earlier
       run that the channel state RAM drops, :doc:`chanram`) and the loop engine's ``upd_o[l]``,
       so the loop gate knows which boundaries have their update
   * - ``ho_pool_i[NCL]``
     - in
     - handover pool bit of each local channel (``ho_pool_o[l]`` of ``acg_acq``): a
       ``ChanCmdHandover`` is refused for a channel whose bit is clear at the check
   * - ``mcode_loaded_i[mcode_slots]``
     - in
     - bit s set once memory-code slot s has had an ``MCODE_DATA`` write since reset
       (``mcode_loaded_o`` of the register file): START refuses a memory-code channel on a slot
       not loaded
   * - ``slot_granted_o``
     - out
     - one-cycle pulse per grant taken by the lane (registered), for ``LANE_SLOTS[l]``
       (``lane_slot_i`` of the register file)

Parameters: ``Cfg``; the struct types of the ports; ``LaneIdx`` (the lane served);
``TreeLevelsPerStage`` (comparator levels between registers in the minimum tree, 2).

Per-channel state
-----------------

All in flops, reset to the values given.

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
     - a slot is granted and its ``slot_done`` has not come: set when the grant is loaded into
       the grant register, cleared by the slot end (0)
   * - ``stop_pend``
     - 1
     - STOP received with a slot in flight: the channel becomes idle at that slot's end (0)
   * - ``next_idx``
     - 48
     - first sample of the channel's next slot: ``start_idx`` at START, ``slot_done.next_idx``
       at every slot end (0)
   * - ``band``
     - 1
     - band read by the channel, from START (0)
   * - ``gen``
     - 2
     - decision generation, incremented by every grant and every START (host or handover):
       tells a stale EDF decision from a current one (0). It is not the 4-bit run generation of
       the architecture page, which the channel state RAM keeps (:doc:`chanram`)
   * - loop gate
     - 7 + 32
     - ``loop_closed``, ``at_bnd``, ``have_cur``,
       ``have_next``, three low bits of the epoch index, the late-update count

Run state of a channel
----------------------

.. list-table::
   :header-rows: 1

   * - from
     - event
     - to
   * - ``ChanIdle``, ``ChanOverrun``, ``ChanCfgError``
     - START with a legal configuration, at the channel RAM handshake
     - ``ChanStarting`` (``next_idx = start_idx``)
   * - ``ChanIdle``, ``ChanOverrun``, ``ChanCfgError``
     - START with an illegal configuration
     - ``ChanCfgError`` (configuration-error event, answered as done)
   * - ``ChanStarting``
     - its first grant is loaded (``first = 1``)
     - ``ChanRunning``
   * - ``ChanRunning``
     - ``slot_done`` with ``overrun`` / ``cfg_error``
     - ``ChanOverrun`` / ``ChanCfgError`` (event)
   * - ``ChanStarting`` or ``ChanRunning``, no slot in flight or being granted
     - its band stops (``band_run_q`` falls); for ``ChanRunning`` also its band starts again
     - ``ChanOverrun`` at once (overrun event)
   * - ``ChanStarting`` or ``ChanRunning``, a slot in flight or being granted
     - the same band stop or start
     - ``lost_pend`` set; at that slot's end ``ChanOverrun`` (overrun event) whatever the slot
       reports, unless ``stop_pend`` (``ChanIdle``) or ``cfg_error`` (``ChanCfgError``)
   * - any, no slot in flight
     - STOP
     - ``ChanIdle`` at once
   * - ``ChanRunning`` with a slot in flight
     - STOP
     - ``ChanIdle`` at that slot's end (``stop_pend``); an overrun reported by that slot still
       raises its event, but the state becomes ``ChanIdle``

A channel is eligible for a grant when its state is ``ChanStarting`` or ``ChanRunning``, it has
no slot in flight, no STOP is pending, its band is running, its loop gate is open, and at least
``SlotGroupsMin`` whole lane groups are written beyond ``next_idx``. A channel whose
``next_idx`` lies beyond the write index (a start in the future) waits until the writer has
passed it by ``SlotGroupsMin`` groups; a channel whose ``next_idx`` is older than the buffer
holds is granted at once with weighted slack 0, and the lane's first read reports the overrun.

Band stop and restart
   A band stop or start is seen one cycle after ``band_run_q`` moves (``band_prev_q`` holds the
   previous value), so no grant follows a stop (eligibility reads the stopped ``band_run_q``).
   A channel of that band that has read its stream (``ChanRunning``), or was started on it
   (``ChanStarting``, stop only), must not continue on the next run, whose ``wr_idx`` restarts
   at 0 and whose samples belong to another time base: it enters ``ChanOverrun`` with the
   overrun event, at once or, with a slot in flight or granted in that cycle, at that slot's
   end (``lost_pend``), whatever the slot reports (a slot granted just before a quick restart
   may read the new run). A STOP or a configuration error in the same cycle wins. A channel
   started while its band is stopped stays ``ChanStarting`` and starts on the next run; the
   host restarts the stopped channels with START after the band runs again.

Channel commands (``acg_sched_cmd``)
------------------------------------

One command at a time; ``host_cmd_ready_o`` is high only in ``CmdIdle``. The command is
registered at its transfer (the register file may change its staging registers afterwards).
The command port serves the host and the acquisition handover through the arbiter below; the
engine does not know which one sent a command.

.. list-table::
   :header-rows: 1

   * - state
     - action
     - next
   * - ``CmdIdle``
     - take a command
     - ``CmdCheck``
   * - ``CmdCheck``
     - check it against the channel's state and act (below); no grant is loaded in this cycle,
       so that a STOP never meets a grant of the same channel
     - ``CmdIdle``, ``CmdRam`` or ``CmdStopWait``
   * - ``CmdRam``
     - offer ``ChanRamStart``, ``ChanRamShadow`` or ``ChanRamRead``; at the handshake a START
       makes the channel ``ChanStarting``
     - ``CmdIdle`` (done), ``CmdReadback`` (READ)
   * - ``CmdReadback``
     - wait for ``ram_rdback_valid_i``; store ``readback_t`` = {current state, ``next_idx``,
       late-update count, context summary}
     - ``CmdIdle`` (done with ``readback_valid_o``)
   * - ``CmdStopWait``
     - wait for the slot end that clears ``in_flight`` (and sets ``ChanIdle``)
     - ``CmdIdle`` (done)

Rules checked in ``CmdCheck``:

* START: refused (``host_cmd_refused_o``) unless the channel is ``ChanIdle``, ``ChanOverrun``
  or ``ChanCfgError``. Then the configuration: ``code_len >= 2``, ``epoch_periods >= 1``,
  ``code_rate <= CodeRateMax``, ``profile < num_profiles``, ``band < num_bands``; for
  ``CodeSrcLfsr`` both LFSR lengths in
  2..14, for ``CodeSrcMemory`` ``mcode_slot < mcode_slots``, the slot loaded since reset
  (``mcode_loaded_i[mcode_slot]``, from the register file) and ``code_len <= 4096``; and the
  ranges of :doc:`../formats` for the start values: ``code_chip < code_len``, ``period_idx <
  epoch_periods``, ``sec_len <= 128``, ``sec_idx < sec_len`` when ``sec_len >= 2``. A failed
  check puts the channel in ``ChanCfgError``, raises ``evt_cfg_error_o`` and answers done; the
  channel RAM is not written.
* HANDOVER (``ChanCmdHandover``, from the acquisition unit): the START above in every respect
  (rules, channel RAM command ``ChanRamStart``, ``ChanStarting``, the channel's new run
  generation), and also refused (``host_cmd_refused_o``) when the channel's ``ho_pool_i`` bit
  is clear in the ``CmdCheck`` cycle. The check cycle decides a race with the host: a pool clear
  before it refuses the handover, and so does a legal host START checked before it (one command
  runs at a time, and the START has made the channel ``ChanStarting``); a handover checked first
  owns the channel, and a host STOP, START or pool clear after it acts on the new run. An
  illegal configuration gives ``ChanCfgError`` and done, as for START.
* STOP: always accepted. Answered in the next cycle, or at the slot end.
* SHADOW: refused unless the channel is ``ChanStarting`` or ``ChanRunning``, and refused when
  the staged ``code_rate`` exceeds ``CodeRateMax`` or the profile is beyond ``num_profiles``.
* READ: always accepted.
* Any other operation is refused.

Answers are one-cycle pulses, registered, one cycle after the command took effect (the RAM
handshake, the readback, the slot end), so ``chan_state_o`` already shows the new state in the
cycle of the pulse. A START or HANDOVER takes 3 cycles plus the channel RAM's handshake latency
(the RAM searches the LFSR start state first), a SHADOW 3 cycles plus its handshake, a READ 4
plus the RAM's; a STOP 2 cycles, or until the slot ends.

Command arbiter (``acg_sched_cmd_arb``)
---------------------------------------

``acg_top`` puts one arbiter between the register file and each scheduler. It has two
requesters of ``host_cmd_t`` (valid/ready): the host (``acg_regs`` ``host_cmd_*[l]``, the
payload shared by the lanes) and the handover (``acg_acq`` ``ho_cmd_*[l]``), and drives the
scheduler's command port.

* While no command is in flight, the port is offered the host command when one is valid, else
  the handover command; so a host command waiting in the same cycle as a handover command goes
  first. An offer the scheduler has not yet taken is held (requester and payload) until the
  transfer, so the port's valid and payload are stable.
* From the transfer until the scheduler's ``host_cmd_done_o`` or ``host_cmd_refused_o`` pulse
  the command is in flight: nothing else is offered and neither requester sees ready, so one
  command per lane is in flight and its answer is unambiguous.
* The answer goes to the requester recorded at the transfer: done and refused to the host's
  ``host_cmd_done_i`` / ``host_cmd_refused_i`` (with the READ readback) or to the handover's
  ``ho_cmd_done_i`` / ``ho_cmd_refused_i``; the other requester sees no pulse.
* The offer is combinational from the requesters (the transfer is in the requester's cycle);
  answers are routed in their own cycle; the next command can be offered in the cycle after an
  answer. A handover command waits at most for the host command in flight and the host
  commands that are already waiting when it ends (the register file issues one at a time, so
  at most one).

Assertions in the arbiter: requesters' valid held and payload stable (assumed), the host never
sends ``ChanCmdHandover`` and the handover sends nothing else (assumed), the handover only for
the lane's channels (assumed), the scheduler answers only a command in flight, once, with a
readback only for a host READ (assumed); the port's valid held and payload stable, nothing
offered and no ready while in flight, no transfer in an answer's cycle, a waiting host command
offered first, one ready at a time and the transfer equal to the requester's, answers one-hot
and to the owner only, a readback only with the host's done. Cover points: both requesters
waiting, a handover waiting when a host command ends, a refused handover.

First-slot grant for the handover latency
   ``acg_top`` taps the lane's grant handshake: ``grant_first[l] = slot_grant_valid_o and
   slot_grant_ready_i and slot_grant_o.first``, ``grant_chan[l] = slot_grant_o.chan``, into
   ``grant_first_i`` / ``grant_chan_i`` of ``acg_acq``, in the cycle the lane takes the grant
   (the ``ACQ_HO_LATENCY`` end point of :doc:`acq`). The scheduler itself has no port for it.
   ``acg_top`` connects the arbiters' handover side, ``ho_pool_i`` and these taps to
   ``acg_acq``.

Earliest-deadline-first selection (``acg_sched_edf``, ``acg_sched_min_tree``)
-------------------------------------------------------------------------------

The weighted slack of channel ``k`` on band ``b`` is ``slack_k * D[b]`` with
``slack_k = next_idx + R - wr_idx[b]``, ``R = 8*sbuf_words - SbufGuardSamples`` (handset 65,280,
wearable 16,128) and ``D[b]`` from ``band_decim_i``. No loop searches the channels: every
channel has its own two-stage pipeline, and registered comparator trees take the minimum.

Because ``D[b]`` is the same for every channel of band ``b``, the channel of band ``b`` with the
smallest weighted slack is the one with the smallest slack, and the overall minimum is the
smaller of the band winners' weighted slacks. So each band has a tree over the unweighted slack,
and only the two band winners are multiplied by their factor and compared. Ties resolve to the
lower channel index in both steps, as the specification asks of the weighted slack. This is
exact, and it saves one multiplier per channel.

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - registers (handset widths)
   * - input
     - band status and decimation registered once for all channels (in ``acg_sched``)
     - ``wr_idx``, running, ``D`` per band
   * - S1 (per channel)
     - ``avail = wr_idx[band] - next_idx`` (48-bit subtract); ``behind`` (negative) and
       ``big`` (at least ``2^17``) from the upper bits
     - ``avail[16:0]``, ``behind``, ``big``, eligibility, gate, band, ``gen``
   * - S2 (per channel)
     - ``over = big or avail > R``; ``enough = !behind and (big or avail >= 16 L)``;
       ``slack = over ? 0 : R - avail``; ``groups = min(256, avail / L)``;
       ``late = over or avail > R - 256 L``; valid = eligible and enough and (gate open or
       late)
     - ``slack`` (16), ``groups`` (9), band, ``gen``, valid
   * - tree (per band)
     - ``log2(NCL)`` levels of compare-and-select over the channels of that band; the smaller
       slack wins, the lower index on a tie; registers after every second level and at the
       root
     - root: valid, index, slack, ``groups``, ``gen``
   * - W (two bands only)
     - ``slack * D[b]`` of each band winner (16 x 6 multiply)
     - weighted slack (22), index, ``groups``, ``gen``, valid
   * - C (two bands only)
     - the smaller weighted slack, the lower index on a tie
     - the decision: valid, index, ``groups``, ``gen``
   * - grant (``acg_sched``)
     - recheck and load the grant register (below)
     - ``slot_grant_t``

Wearable widths: ``avail`` 15 bits, ``slack`` 14; with one band there is no W or C stage. The
trees have 3 register levels for 64 channels (levels 2, 4, 6) and 2 for 8 (levels 2, 3). Each
stage holds one 48-bit subtract, or a 17-bit subtract with compares, or two comparator levels of
16 bits with their multiplexers, or one 16 x 6 multiply, or one 22-bit compare.

The tree inputs are masked with each channel's current eligibility and generation, so a channel
that was just granted leaves the decisions after the trees' latency, not after the whole
pipeline.

Stale decisions
   A decision describes the channels as they were up to seven cycles before. The grant stage
   loads it only if the winner is still eligible now and its generation is unchanged. Every
   event that changes a channel's ``next_idx`` either needs a slot in flight (a slot end: the
   channel was not eligible since its grant, and the grant changed the generation) or a START
   (which changes the generation). So an accepted decision was computed from the current
   ``next_idx``; the write index can only have grown since, so ``max_groups`` is still fully
   written, and the slack is at most a few samples pessimistic. A band stop moves every running or
   starting channel of the band out of the eligible states ("Band stop and restart"), so no
   decision from the old run is granted on the new one. Two generation bits suffice: within one
   pipeline latency a channel sees at most one grant and one START (a second grant needs a fresh
   decision, which takes the whole latency).

Mixed decisions
   The tree inputs drop a channel granted since the decision's snapshot at once, while a
   channel that became eligible since then (a slot end, a START, a loop update, a band start)
   joins the decisions only after the whole EDF latency ``L`` (7 handset, 4 wearable). If both
   happened since the snapshot, the decision is the earliest deadline of a set that existed in
   no single cycle: with channel A granted and channel B's slot ended in the same cycle, it can
   name a channel C with a later deadline than B. The grant stage therefore drops every decision
   taken while a grant load and such an event both lie less than ``L`` cycles back (two
   saturating age counters, ``grant_age`` and ``add_age``); the next decision is then consistent
   with one cycle's state, minus the channels granted since. This costs at most ``L`` cycles on
   the next grant after a grant that meets a slot end. A channel that becomes eligible only
   because the writer passes ``SlotGroupsMin`` groups (or the late-update margin) is not counted
   as an event: its slack is then the largest an eligible channel of its band can have.

Latency
   From an event (slot end, START, band status change) to ``slot_grant_valid_o``: 1 (state or
   band registers) + 2 (S1, S2) + tree stages + 2 (W, C; two bands only) + 1 (grant register):
   9 cycles for the handset (64 local channels, two bands), 6 for the wearable (8 local
   channels, one band). After a grant is loaded in cycle t, the next can load in cycle t + 1
   when the decision already names another channel and no slot end, START or loop update took
   effect in the last ``L`` cycles, and at the latest in cycle t + 1 + ``L``: t + 8 for the
   handset, t + 5 for the wearable.

Grant register and lane prefetch
   The grant register holds one grant until the lane takes it (valid/ready); the channel
   counts as in flight from the load on. ``slot_grant_o.chan`` is the global channel,
   ``first`` is set for the first slot after START, ``start_idx = next_idx`` and ``max_groups``
   comes from S2. The lane takes a grant when no other slot is waiting (:doc:`lane`), so the
   register is the "grant queued ahead": while the lane runs slot n and holds slot n+1, the
   register already holds slot n+2.

The lane never starves
   Let the lane start slot n at cycle s; slots have at least ``SlotGroupsMin`` = 16 groups, one
   group per cycle, so slot n ends at s + 16 at the earliest. At s the lane's waiting place
   frees and the lane takes the grant register's content (slot n+1) in that cycle. If some
   channel other than those in flight has been eligible for the decision latency, the register
   holds its grant again by s + 8 at the latest (the grant taken at s, with a mixed decision
   dropped, can hide it for that long), and the lane takes it when slot n+1 starts. So whenever
   slot n+1 starts, the grant for slot n+2 is already waiting, with at least 8 cycles of slot n
   left to read its context and
   send its sample read request (:doc:`lane`). A channel that becomes eligible only later (its slot
   end, which the lane reports after its write-back, or the writer reaching 16 groups) is
   offered 9 cycles after that event. The lane therefore idles only when no channel apart from
   those in flight (the one in the grant register, the lane's waiting slot and the up to two
   slots in its pipeline) has 16 groups written, or after slots cut short by an epoch boundary
   or an overrun, which the lane states for slots shorter than its pipeline.

Grant rate and load
   At the handset's target (64 channels at 20.46 Msps and 64 at 4.092 Msps, 1 ms epochs) a lane
   serves 32 channels of each rate. A channel is granted as soon as 16 groups (128 samples) are
   written, so slots are short, about 16 to 20 groups: some 6.1 million slots per second per
   lane, one every 67 core cycles, far below the one every 6 cycles the grant path sustains in
   the worst case.

Loop gate
---------

START accepts ``loop_closed`` (the loop engine is part of the block); a channel without it never
waits. ``loop_upd_t.target_epoch`` is the index of the epoch whose opening boundary the
update is for (the update computed from epoch e has ``target_epoch = e + 2``), as the channel
RAM and the lane use it.

* At START: ``epoch = 0``, ``at_bnd = 1`` and ``have_cur = have_next = 1`` (epochs 0 and 1 need
  no update).
* At a slot end: ``at_bnd = epoch_closed``; when an epoch closed, ``epoch`` increments,
  ``have_cur = have_next``, ``have_next = 0``.
* At an accepted loop update (after the slot end of the same cycle): if the low three bits of
  ``target_epoch`` equal ``epoch``, ``have_cur = 1``; if they equal ``epoch + 1``,
  ``have_next = 1``; otherwise the update is stale and ignored here (the lane never applies it
  either).
* The gate is closed when ``loop_closed and at_bnd and !have_cur``: the next slot would open an
  epoch whose update is missing. A channel behind a closed gate takes part in the selection
  only when its slack is below one slot (``avail > R - 256 L``, the unweighted form of "weighted
  slack below one slot of its band"); such a grant counts one late update (saturating 32-bit
  count, read as ``READBACK[9]``, cleared by START).

The count is taken at the grant; the lane decides the record's ``late_update`` flag when it
reads the shadows for that slot. An update that arrives between the two is applied and the
record is not flagged, while the count has moved: the count can exceed the number of flagged
records by such races.

Ordering the gate relies on
   The update computed from epoch e reaches the scheduler after the slot end that closed epoch e
   (the loop engine starts from the lane's epoch output, and its pipeline is far longer than the
   lane's path from the epoch output to ``slot_done``), and before epoch e + 2 would open
   without it; three epoch bits therefore tell the two awaited boundaries from each other. An
   update of a run before the channel's latest START that is still in the loop engine carries
   that run's generation: the channel state RAM drops it and does not report it as stored
   (:doc:`chanram`, "Run generation"), so it never reaches the gate either, whatever its epoch
   index. (A run generation repeats after 16 STARTs of the channel; an update would have to
   stay in the loop engine across 16 STARTs of its channel to be taken for a current one.)

Events and status
-----------------

``evt_overrun_o`` pulses one cycle after a ``slot_done`` with ``overrun``; ``evt_cfg_error_o``
after a ``slot_done`` with ``cfg_error`` (a configuration the lane refuses beyond this unit's
checks) or a START refused for its configuration. ``chan_state_o[k]`` is the state register.

Choices where the specification is silent
-----------------------------------------

* The configuration fields a channel does not use are not checked (LFSR lengths of a
  memory-code channel, ``mcode_slot`` of an LFSR channel), as the lane does.
* The start-value ranges of :doc:`../formats` and the memory-code length limit are checked at
  START, so that the channel is in ``ChanCfgError`` when START answers, as the lane would refuse
  it at its first slot anyway.
* "A commit on a channel that is stopped applies at its start" is read as: a SHADOW on a
  ``ChanStarting`` channel (enabled, not yet run) applies at its first boundary; SHADOW on an
  idle channel is refused, as :doc:`../registers` says.
* A SHADOW with ``code_rate > CodeRateMax`` or a profile beyond ``num_profiles`` is refused
  (the rule of START applied to the values SHADOW brings).
* A start index not yet written waits; "overrun at once" applies to a start index older than
  the buffer holds.
* STOP wins over an overrun reported by the same slot: the channel becomes idle, the event is
  still raised.

Assertions
----------

Handshake stability of ``slot_grant`` and ``ram_cmd``; no grant to a channel in flight and no
slot end from a channel without one (assumed of the lane); slot ends and loop updates from this
lane's channels only; a slot end never moves ``next_idx`` backwards (assumed); one-hot decoding
of grants and slot ends; STOP never meets a grant or a slot end of the same channel; legal run
and command states; exactly one answer per command. In ``acg_sched_min_tree``: the decision is
valid exactly when an entry was valid, and no valid entry had a smaller key (or an equal key
and a lower index) than the winner. In ``acg_sched_edf``: decided lengths within
``SlotGroupsMin`` .. ``SlotGroupsMax``.

Size
----

A generic Yosys synthesis (``synth -flatten``, not mapped to ASAP7) of the two handset
schedulers gives about 136,000 generic cells, 18,000 of them flops. Per channel, the largest
parts are the 48-bit subtract of S1, the 48-bit ``next_idx`` and the S1 and S2 registers. An
incremental "samples available" counter per channel, recomputed by one shared subtract at each
slot end, would remove the per-channel subtract at the cost of handling band restarts and far
start indices; it is not built.

Checks run
----------

Run: ``make lint-handset lint-wearable`` (Verilator ``-Wall`` and slang ``-Wextra`` on
``acg_top``), Verible format and lint on the unit's files, ``make elab`` (Yosys: no latch, loop
or multiple driver) in both configurations, and the unit tests ``make test TESTS='sched_*'``
(written separately from the specification, ``dv/tests/sched``) in both configurations. The
decision-consistency rule (mixed decisions) was added after ``sched_edf_order`` found grants
that matched no single cycle's earliest deadline; both configurations of that test pass with
it. The band stop and restart rule ("Band stop and restart") passes the same lint, elaboration
and the 13 ``sched_*`` tests, none of which covers it yet (a test is owed by the test writer).

Cost of the mixed-decision drop, measured in ``sched_full_rate`` (handset, 64 channels at the
tracking-capacity load, three epochs): of 18,167 slot ends, 7,381 had the next grant taken at the
lane model's own three-cycle turnaround (no wait), 10,708 after 20 cycles or more (no channel had
samples ready: the lane is 26.5 % busy) and 78 after 5 to 18 cycles, the only gaps the drop could
have caused (at most about 1,200 of 1,227,600 cycles); no overrun, worst lag 0.3 % of an epoch.
Every grant there allowed at least 16 groups; a load made of many slots cut short at epoch
boundaries was not measured, and narrowing the drop to the channels added since the snapshot is not
built. Not run: formal proofs, coverage, synthesis timing.

After ``ChanCmdHandover``, ``ho_pool_i``, the command arbiter and the loop gate's input from the
lane's stored pulse were added: ``make lint-handset lint-wearable``, ``make elab``, Verible
format and lint on the changed files, the 13 ``sched_*`` tests (the harness ties ``ho_pool_i``
to 0 and sends no handover), and the top-level tests of both configurations listed in
:doc:`regs`, which send every host command through the arbiter. No test yet sends a handover
command, races one against a host command or a pool clear, or checks the first-grant tap; those
tests come with the acquisition's top-level tests, written separately. Not run: a formal proof
of the arbiter.
