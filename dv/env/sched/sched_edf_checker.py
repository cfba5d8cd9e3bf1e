"""Checks of every grant, slot end, state and event of one lane's scheduler against the
reference model SchedRefModel (doc/units/sched.rst).

Per grant (offered at cycle o):
  * the channel is this lane's and takes part in the selection in the model (starting or
    running, no slot in flight, no stop pending, its band running, not at a boundary while
    draining) in the cycles of the G stage;
  * first is set exactly for the first slot after START, start_idx is the model's next_idx;
  * it is ready and the slot length is exact: for some cycle c of the A stage window
    (o - A_WINDOW .. o - 1), avail(c) >= need (NeedLate with the loop gate closed) and
    max_groups = min(avail(c), SlotGroupsMax), avail in whole groups written past next_idx;
  * earliest deadline first: no other channel that took part throughout the decision window
    (o - DECIDE_FROM .. o - DECIDE_TO), with its key settled, had a model deadline earlier
    than the winner's by more than the key's resolution (KEY_TOL_UNITS key units plus one
    word of its band), and the winner's deadline was due (at most o plus that tolerance).
Per channel: no stretch of the run in which it took part and was ready lasted longer than the
slots of every other channel of the lane (their longest slots seen, plus overhead), so no
eligible channel is starved. Per run: the design's chan_state_o follows the model's state
within STATE_SLACK cycles, and the overrun events are the model's.
"""

from __future__ import annotations

from env.lane.lane_cfg import SLOT_GROUPS_MAX
from env.sched.sched_ref_model import KEY_UNIT, SchedRefModel

A_WINDOW = 6          # W, R, A, G stages before the grant register's output, with margin
DECIDE_FROM = 16      # tree latency (3 handset, 2 wearable) + C + W..G, with margin
DECIDE_TO = 4
KEY_SETTLE = 8        # the five-stage key pipeline after a request, with margin
KEY_TOL_UNITS = 3     # now/KeyUnit truncation, dist*P truncation, "at least one unit ahead"
STATE_SLACK = 6
SLOT_OVERHEAD = 24    # per slot: the lane's gap and the grant path, generous
STARVE_STEP = 64      # sampling step of the starvation check, cycles


class SchedGrantChecker:
    """check(model, mon) -> problems (one line each)."""

    def __init__(self, cfg: dict, lane_idx: int, gap_cycles: int = 0):
        self.cfg = cfg
        self.lane_idx = lane_idx
        self.gap = gap_cycles

    def tol(self, model: SchedRefModel, k: int, cycle: int) -> float:
        band = model.chans[k].band.at(cycle)
        return KEY_TOL_UNITS * KEY_UNIT + 8 * model.period(band, cycle)

    def check(self, model: SchedRefModel, mon, end_cycle: int) -> list[str]:
        problems = list(model.problems)
        problems += self.check_grants(model, mon.grants)
        problems += self.check_starvation(model, mon, end_cycle)
        problems += self.check_states(model, mon, end_cycle)
        problems += self.check_events(model, mon)
        return problems

    # ---- Grants ------------------------------------------------------------------------------
    def check_grants(self, model: SchedRefModel, grants) -> list[str]:
        out = []
        nl = self.cfg["num_lanes"]
        for g in grants:
            o = g["offer"]
            chan = g["chan"]
            if chan % nl != self.lane_idx:
                out.append(f"grant of channel {chan} on lane {self.lane_idx}")
                continue
            k = model.local(chan)
            c = model.chans[k]
            head = f"grant of channel {chan} (local {k}) offered at {o}"
            if not any(model.takes_part(k, t) for t in range(o - 3, o)):
                out.append(f"{head}: not taking part (state {c.state.at(o - 1)}, in flight "
                           f"{c.flight.at(o - 1)}, stop pending {c.stop_pend.at(o - 1)}, "
                           f"drain {model.drain.at(o - 1)} at boundary {c.at_bnd.at(o - 1)})")
                continue
            first = c.state.at(o - 1) == 1
            if bool(g["first"]) != first:
                out.append(f"{head}: first {g['first']}, model {int(first)}")
            if g["start_idx"] != c.next_idx.at(o - 1):
                out.append(f"{head}: start_idx {g['start_idx']}, model next_idx "
                           f"{c.next_idx.at(o - 1)}")
            ok = False
            seen = []
            for t in range(o - A_WINDOW, o):
                avail = model.avail_groups(k, t)
                need = model.need_at(k, t)
                seen.append((t, avail, need))
                if avail >= need and g["max_groups"] == min(avail, SLOT_GROUPS_MAX):
                    ok = True
                    break
            if not ok:
                out.append(f"{head}: max_groups {g['max_groups']}, model (cycle, avail, need) "
                           f"{seen[-3:]}")
            out += self.check_edf(model, g, k, head)
        return out

    def check_edf(self, model: SchedRefModel, g: dict, k: int, head: str) -> list[str]:
        o = g["offer"]
        key_k = model.deadline(k, o - 1)
        tol = self.tol(model, k, o - 1)
        out = []
        if key_k > o + tol:
            out.append(f"{head}: granted at {o} before its deadline {key_k:.0f}")
        lo, hi = o - DECIDE_FROM, o - DECIDE_TO
        for j in range(model.ncl):
            if j == k:
                continue
            cj = model.chans[j]
            if cj.rekey.at(hi) > lo - KEY_SETTLE:
                continue
            if not all(model.takes_part(j, t) for t in range(lo, hi + 1)):
                continue
            key_j = model.deadline(j, lo)
            if key_j < key_k - max(tol, self.tol(model, j, lo)):
                out.append(f"{head} with deadline {key_k:.0f}: local {j} took part with the "
                           f"earlier deadline {key_j:.0f}")
        return out

    # ---- Starvation --------------------------------------------------------------------------
    def check_starvation(self, model: SchedRefModel, mon, end_cycle: int) -> list[str]:
        longest = {}
        for g in mon.grants:
            k = model.local(g["chan"])
            longest[k] = max(longest.get(k, 0), g["max_groups"])
        total = sum(longest.values())
        out = []
        if not mon.grants:
            return out
        begin = min(g["offer"] for g in mon.grants) - 1
        for k in range(model.ncl):
            bound = total - longest.get(k, 0) + model.ncl * (SLOT_OVERHEAD + self.gap) \
                + DECIDE_FROM + 2 * self.tol(model, k, begin)
            since = None
            for t in range(begin, end_cycle, STARVE_STEP):
                waiting = model.takes_part(k, t) and model.ready(k, t) \
                    and model.deadline(k, t) <= t
                if not waiting:
                    since = None
                    continue
                if since is None:
                    since = t
                elif t - since > bound:
                    out.append(f"local {k}: ready and taking part from cycle {since} to {t} "
                               f"without a grant (bound {bound:.0f} cycles)")
                    break
        return out

    # ---- States and events -------------------------------------------------------------------
    def check_states(self, model: SchedRefModel, mon, end_cycle: int) -> list[str]:
        out = []
        for cycle, states in mon.states:
            for k in range(model.ncl):
                got = states[k]
                h = model.chans[k].state
                if not any(h.at(t) == got for t in range(cycle - STATE_SLACK,
                                                          cycle + STATE_SLACK + 1)):
                    out.append(f"cycle {cycle}: local {k} in state {got}, model "
                               f"{h.at(cycle)}")
                    break
            if len(out) > 10:
                break
        return out

    def check_events(self, model: SchedRefModel, mon) -> list[str]:
        want = sorted(model.events_overrun)
        got = sorted(mon.overruns)
        if len(want) != len(got):
            return [f"{len(got)} overrun events at {got[:8]}, model {len(want)} at {want[:8]}"]
        out = []
        for a, b in zip(want, got):
            if abs(a - b) > STATE_SLACK:
                out.append(f"overrun event at {b}, model at {a}")
        return out
