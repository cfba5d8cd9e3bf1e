"""Reference model of one lane's channel scheduler, written from the scheduler's unit page
(doc/units/sched.rst: "Run state of a channel", "Epoch slots and readiness", "Loop gate",
"Earliest-deadline-first key and time base", "Power hooks") and never from the RTL.

It replays what the harness recorded, in cycle order: the commands and when they took effect,
the lane's slot ends, the loop updates, band runs, drain level and park-stop pulses, resets,
and the write index of each band. Per local channel it keeps the run state, the slot in
flight, the read index, the epoch length measurement (ep_acc, ep_len, bnd_seen, len_known),
need, the loop gate and the late-update count, the run count of each band, and the time its
key was last requested. Every quantity is a History, so a checker reads any of them at any
cycle. The model takes nothing from the design's own state: grants only mark a slot in flight
(a grant offered is committed) and are checked against the model by SchedGrantChecker.
"""

from __future__ import annotations

from env.common.history import History
from env.lane.lane_cfg import CHAN_CFG_ERROR, CHAN_IDLE, CHAN_OVERRUN, CHAN_QUIESCED, \
    CHAN_RUNNING, CHAN_STARTING, SBUF_GUARD_SAMPLES, SBUF_WORD_SAMPLES, SLOT_GROUPS_MAX, \
    SLOT_GROUPS_MIN

EP_LEN_MAX = (1 << 20) - 1  # EpochLenWidth = 20, saturating
STOPPED = (CHAN_IDLE, CHAN_OVERRUN, CHAN_CFG_ERROR, CHAN_QUIESCED)
ACTIVE = (CHAN_STARTING, CHAN_RUNNING)
KEY_UNIT = 256
PERIOD_SPAN = 1024  # the sample period is measured between crossings of multiples of 1,024

# Event kinds in the order the page applies them within one cycle.
EV_RESET, EV_BAND, EV_DONE, EV_UPDATE, EV_START, EV_CFG_ERROR, EV_STOP, EV_PARK_STOP, \
    EV_DRAIN, EV_GRANT = range(10)


IDX_MOD = 1 << 48


def d48(a: int, b: int) -> int:
    """a - b modulo 2^48 as a signed distance (the page's 48-bit subtracts)."""
    d = (a - b) % IDX_MOD
    return d - IDX_MOD if d >= IDX_MOD // 2 else d


def unit_constants(cfg: dict) -> dict:
    """The unit's constants of the configuration (page, "Parameters and ports")."""
    lane = cfg["lane_samples"]
    size = SBUF_WORD_SAMPLES * cfg["sbuf_words"]
    r = size - SBUF_GUARD_SAMPLES
    urgent = size // 4
    need_late = (r - urgent) // lane
    return {"L": lane, "R": r, "urgent": urgent, "need_late": need_late,
            "need_max": min(SLOT_GROUPS_MAX, need_late), "ncl": cfg["num_channels"]
            // cfg["num_lanes"]}


def need_of(ep_len: int, ep_acc: int, len_known: bool, k: dict) -> int:
    """need = clamp(ceil((rem + margin) / L), SlotGroupsMin, NeedMax)."""
    lane = k["L"]
    rem = max(ep_len - ep_acc, 0) if len_known else 0
    margin = lane + ep_len // 256
    need = -(-(rem + margin) // lane)
    return min(max(need, SLOT_GROUPS_MIN), k["need_max"])


class ChanModel:
    """Histories of one local channel."""

    def __init__(self):
        self.state = History(CHAN_IDLE)
        self.flight = History(False)
        self.stop_pend = History(False)   # STOP or quiesce stop waiting for the slot end
        self.next_idx = History(0)
        self.need = History(SLOT_GROUPS_MIN)
        self.gate_closed = History(False)
        self.at_bnd = History(True)
        self.band = History(0)
        self.rekey = History(-1)          # cycle the key was last requested
        self.late = History(0)
        # Scalars of the replay.
        self.ep_acc = 0
        self.ep_len = 0
        self.bnd_seen = False
        self.len_known = False
        self.loop_closed = False
        self.epoch = 0
        self.have_cur = True
        self.have_next = True
        self.lost_pend = False
        self.quiesce_pend = False
        self.late_count = 0


class SchedRefModel:
    """Build with the harness records, then read the histories.

    cfg: configuration dict; lane_idx: the lane; records: a dict with
      wr[b]       [(cycle, write index)] of band b
      running[b]  [(cycle, running)] of band b
      decim[b]    decimation factor of band b
      starts      [(cycle, local, start_idx, band, loop_closed)] STARTs that took effect
      cfg_errors  [(cycle, local)] STARTs refused for their configuration
      stops       [(cycle, local)] STOP commands at their check cycle
      updates     [(cycle, local, target_epoch)] loop updates stored
      dones       slot_done dicts with "cycle"
      grants      grant dicts with "offer"
      drain       [(cycle, level)]
      park_stops  [cycle]
      resets      [cycle] reset releases (the model starts over)
    """

    def __init__(self, cfg: dict, lane_idx: int):
        self.cfg = cfg
        self.lane_idx = lane_idx
        self.k = unit_constants(cfg)
        self.ncl = self.k["ncl"]
        self.problems: list[str] = []
        self.events_overrun: set[int] = set()  # cycles of the overrun pulses the page raises

    def local(self, chan: int) -> int:
        return chan // self.cfg["num_lanes"]

    # ---- Inputs ------------------------------------------------------------------------------
    def build(self, rec: dict) -> None:
        nb = self.cfg["num_bands"]
        self.wr = []
        for b in range(nb):
            h = History(0)
            for cycle, value in rec["wr"][b]:
                h.set(cycle, value)
            self.wr.append(h)
        self.wr_log = rec["wr"]
        self.decim = list(rec["decim"])
        self.band_run = []
        for b in range(nb):
            h = History(False)
            for cycle, value in rec["running"][b]:
                h.set(cycle, bool(value))
            self.band_run.append(h)
        self.build_periods()
        self.drain = History(False)
        for cycle, level in rec.get("drain", []):
            self.drain.set(cycle, bool(level))
        self.chans = [ChanModel() for _ in range(self.ncl)]
        ev = []
        for cycle in rec.get("resets", []):
            ev.append((cycle, EV_RESET, 0, None))
        for b in range(nb):
            prev = False
            for cycle, value in rec["running"][b]:
                if bool(value) != prev:
                    # Seen one cycle after the input moves.
                    ev.append((cycle + 1, EV_BAND, b, bool(value)))
                prev = bool(value)
        for d in rec["dones"]:
            ev.append((d["cycle"], EV_DONE, self.local(d["chan"]), d))
        for cycle, k, target in rec.get("updates", []):
            ev.append((cycle, EV_UPDATE, k, target))
        for cycle, k, start_idx, band, closed in rec["starts"]:
            ev.append((cycle, EV_START, k, (start_idx, band, closed)))
        for cycle, k in rec.get("cfg_errors", []):
            ev.append((cycle, EV_CFG_ERROR, k, None))
        for cycle, k in rec.get("stops", []):
            ev.append((cycle, EV_STOP, k, None))
        for cycle in rec.get("park_stops", []):
            ev.append((cycle, EV_PARK_STOP, 0, None))
        for g in rec["grants"]:
            ev.append((g["offer"], EV_GRANT, self.local(g["chan"]), g))
        ev.sort(key=lambda e: (e[0], e[1], e[2]))
        for cycle, kind, k, value in ev:
            self.apply(cycle, kind, k, value)

    # ---- Replay ------------------------------------------------------------------------------
    def set_state(self, cycle: int, c: ChanModel, state: int) -> None:
        c.state.set(cycle, state)

    def refresh(self, cycle: int, c: ChanModel) -> None:
        """need and the gate from the scalars."""
        c.need.set(cycle, need_of(c.ep_len, c.ep_acc, c.len_known, self.k))
        c.gate_closed.set(cycle, c.loop_closed and c.at_bnd.at(cycle) and not c.have_cur)

    def apply(self, cycle: int, kind: int, k: int, value) -> None:
        if kind == EV_RESET:
            self.chans = [ChanModel() for _ in range(self.ncl)]
            for c in self.chans:
                for h in (c.state, c.flight, c.stop_pend, c.next_idx, c.need, c.gate_closed,
                          c.at_bnd, c.band, c.rekey, c.late):
                    h.set(cycle, h.values[0])
            return
        if kind == EV_BAND:
            for c in self.chans:
                if c.band.at(cycle) != k:
                    continue
                state = c.state.at(cycle)
                hit = state == CHAN_RUNNING or (state == CHAN_STARTING and not value)
                if state == CHAN_STARTING and value:
                    c.rekey.set(cycle, cycle)
                if not hit:
                    continue
                if c.flight.at(cycle):
                    c.lost_pend = True
                else:
                    self.set_state(cycle, c, CHAN_OVERRUN)
                    self.events_overrun.add(cycle + 1)
            return
        c = self.chans[k]
        if kind == EV_GRANT:
            g = value
            if c.flight.at(cycle):
                self.problems.append(f"grant of local {k} offered at {cycle} with a slot in "
                                     f"flight")
            c.flight.set(cycle, True)
            if c.state.at(cycle) == CHAN_STARTING:
                self.set_state(cycle, c, CHAN_RUNNING)
            if c.gate_closed.at(cycle):
                c.late_count = min(c.late_count + 1, (1 << 32) - 1)
                c.late.set(cycle, c.late_count)
            return
        if kind == EV_DONE:
            self.slot_end(cycle, k, c, value)
            return
        if kind == EV_UPDATE:
            target = value & 7
            was_closed = c.gate_closed.at(cycle)
            if target == c.epoch:
                c.have_cur = True
            elif target == (c.epoch + 1) & 7:
                c.have_next = True
            self.refresh(cycle, c)
            if was_closed and not c.gate_closed.at(cycle) and not c.flight.at(cycle):
                c.rekey.set(cycle, cycle)
            return
        if kind == EV_START:
            start_idx, band, closed = value
            self.set_state(cycle, c, CHAN_STARTING)
            c.band.set(cycle, band)
            c.next_idx.set(cycle, start_idx)
            c.ep_acc = 0
            c.ep_len = 0
            c.bnd_seen = False
            c.len_known = False
            c.loop_closed = bool(closed)
            c.epoch = 0
            c.have_cur = c.have_next = True
            c.at_bnd.set(cycle, True)
            c.lost_pend = False
            c.quiesce_pend = False
            c.stop_pend.set(cycle, False)
            c.late_count = 0
            c.late.set(cycle, 0)
            c.rekey.set(cycle, cycle)
            self.refresh(cycle, c)
            return
        if kind == EV_CFG_ERROR:
            self.set_state(cycle, c, CHAN_CFG_ERROR)
            return
        if kind == EV_STOP:
            if c.flight.at(cycle) and not c.flight.at(cycle + 1):
                # Checked in the cycle of the slot end: it waits for that slot end, whose
                # in_flight clears in the next cycle.
                self.set_state(cycle + 1, c, CHAN_IDLE)
            elif c.flight.at(cycle) and c.state.at(cycle) == CHAN_RUNNING:
                c.stop_pend.set(cycle, True)
                c.quiesce_pend = False
            else:
                self.set_state(cycle, c, CHAN_IDLE)
            return
        if kind == EV_PARK_STOP:
            for c in self.chans:
                if c.state.at(cycle) not in ACTIVE:
                    continue
                if c.flight.at(cycle):
                    if not c.stop_pend.at(cycle):
                        c.stop_pend.set(cycle, True)
                        c.quiesce_pend = True
                else:
                    self.set_state(cycle, c, CHAN_QUIESCED)
            return

    def slot_end(self, cycle: int, k: int, c: ChanModel, d: dict) -> None:
        if not c.flight.at(cycle):
            self.problems.append(f"slot end of local {k} at {cycle} without a slot in flight")
        start = c.next_idx.at(cycle)
        length = d48(d["next_idx"], start)
        if length < 0:
            self.problems.append(f"slot end of local {k} at {cycle} moves next_idx back")
        # Run state at the slot end.
        state = c.state.at(cycle)
        if c.stop_pend.at(cycle):
            self.set_state(cycle, c, CHAN_QUIESCED if c.quiesce_pend else CHAN_IDLE)
            if c.quiesce_pend and d["overrun"]:
                self.events_overrun.add(cycle + 1)
        elif d["cfg_error"]:
            self.set_state(cycle, c, CHAN_CFG_ERROR)
        elif c.lost_pend or d["overrun"]:
            self.set_state(cycle, c, CHAN_OVERRUN)
            self.events_overrun.add(cycle + 1)
        elif state == CHAN_STARTING:
            self.set_state(cycle, c, CHAN_RUNNING)
        c.stop_pend.set(cycle, False)
        c.lost_pend = False
        c.quiesce_pend = False
        # Loop gate, in the slot end's cycle.
        c.at_bnd.set(cycle, bool(d["epoch_closed"]))
        if d["epoch_closed"]:
            c.epoch = (c.epoch + 1) & 7
            c.have_cur = c.have_next
            c.have_next = False
        # Pointer RAM write in the next cycle: in flight until then.
        nxt = cycle + 1
        c.ep_acc = min(c.ep_acc + max(length, 0), EP_LEN_MAX)
        if d["epoch_closed"]:
            if c.bnd_seen:
                c.ep_len = c.ep_acc
                c.len_known = True
            c.bnd_seen = True
            c.ep_acc = 0
        c.next_idx.set(nxt, d["next_idx"])
        c.flight.set(nxt, False)
        c.rekey.set(nxt, nxt)
        self.refresh(cycle, c)

    # ---- Queries -----------------------------------------------------------------------------
    def wr_at(self, band: int, cycle: int) -> int:
        return self.wr[band].at(cycle)

    def need_at(self, k: int, cycle: int) -> int:
        c = self.chans[k]
        return self.k["need_late"] if c.gate_closed.at(cycle) else c.need.at(cycle)

    def avail_groups(self, k: int, cycle: int) -> int:
        c = self.chans[k]
        return d48(self.wr_at(c.band.at(cycle), cycle), c.next_idx.at(cycle)) // self.k["L"]

    def takes_part(self, k: int, cycle: int) -> bool:
        """The page's selection condition, without the key's own pipeline state."""
        c = self.chans[k]
        return (c.state.at(cycle) in ACTIVE and not c.flight.at(cycle)
                and not c.stop_pend.at(cycle) and self.band_run[c.band.at(cycle)].at(cycle)
                and not (self.drain.at(cycle) and c.at_bnd.at(cycle)))

    def ready(self, k: int, cycle: int) -> bool:
        return self.avail_groups(k, cycle) >= self.need_at(k, cycle)

    def period(self, band: int, cycle: int) -> float:
        """Band sample period in core cycles as the page measures it: between the last two
        crossings of a multiple of 1,024 samples by the write index within the band's current
        run; five core cycles per port sample times D before the first measurement."""
        return self.periods[band].at(cycle)

    def build_periods(self) -> None:
        """The period of each band over time: nominal from each run start (the cycle the run is
        seen), measured between two crossings of a multiple of PERIOD_SPAN within the run."""
        self.periods = []
        for band, log in enumerate(self.wr_log):
            default = 5.0 * self.decim[band]
            h = History(default)
            run = self.band_run[band]
            events = [(c, 0, bool(v)) for c, v in zip(run.cycles[1:], run.values[1:])]
            events += [(c, 1, v) for c, v in log]
            running = False
            last_cross = None
            prev = None
            for c, kind, v in sorted(events, key=lambda e: (e[0], e[1])):
                if kind == 0:
                    if v and not running:
                        h.set(c + 1, default)
                        last_cross = None
                        prev = None
                    running = v
                    continue
                if running and prev is not None and v // PERIOD_SPAN != prev // PERIOD_SPAN:
                    if last_cross is not None:
                        h.set(c, (c - last_cross) / PERIOD_SPAN)
                    last_cross = c
                prev = v if running else None
            self.periods.append(h)

    def deadline(self, k: int, cycle: int) -> float:
        """Model key in core cycles: the time the samples the channel waits for are written,
        predicted at the time its key was last requested (never earlier than that time)."""
        c = self.chans[k]
        t_key = max(c.rekey.at(cycle), 0)
        band = c.band.at(t_key)
        ready_idx = c.next_idx.at(t_key) + self.need_at(k, t_key) * self.k["L"]
        dist = d48(ready_idx, self.wr_at(band, t_key))
        if dist <= 0:
            return float(t_key)
        return t_key + min(dist, (1 << 17) - 1) * self.period(band, t_key)
