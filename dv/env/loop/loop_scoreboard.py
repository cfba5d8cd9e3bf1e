"""Scoreboard of the tracking-loop engine: every record and loop update against the reference
model (acg_model.loop.LoopEngine), per channel in epoch order.

The model processes the epochs the design took (log E lines, each an epoch with its lock
results) in the order taken; register commands that act while epochs flow are model events
placed between the epochs taken before and after them. Checked: one record per epoch taken,
records in the order the epochs were taken, each record's epoch unchanged, its band, PLL, FLL
and DLL fields and lock results equal to the model's; per channel, the updates in order with the
model's values on the lane c mod num_lanes; no update where the model writes none. Every
mismatch names the test-visible fields: channel, epoch index, field, model and design values.
"""

from __future__ import annotations

from collections import defaultdict

REC_FIELDS = ("band", "pll_disc", "fll_disc", "dll_disc")
LOCK_FIELDS = ("status", "cn0", "sym_end", "sym_valid", "sym_bit", "sym_soft", "fll_corr",
               "carr_corr")


class LoopScoreboard:
    def __init__(self, engine, num_lanes):
        self.engine = engine
        self.nl = num_lanes
        self.done_epochs = 0       # log epochs already modelled
        self.done_records = 0
        self.done_updates = 0
        self.want_records = defaultdict(list)   # chan -> expected records not yet seen
        self.want_updates = defaultdict(list)   # chan -> (epoch index, update) not yet seen
        self.results = []          # (epoch, lock, model output) in the order taken
        self.checked_records = 0
        self.checked_updates = 0
        self.model_updates = 0     # updates the model wrote so far
        self.events = []           # (cycle, fn): model actions after the epochs taken by cycle

    def add_event(self, cycle, fn) -> None:
        """A model action (a register command acting while epochs flow) that comes after every
        epoch taken at or before cycle and before every later one."""
        self.events.append((cycle, fn))
        self.events.sort(key=lambda ev: ev[0])

    def apply_events(self, before_cycle) -> None:
        while self.events and self.events[0][0] < before_cycle:
            self.events.pop(0)[1]()

    def model_epochs(self, log) -> None:
        """Run the model on the epochs taken since the last call."""
        for item in log.epochs[self.done_epochs:]:
            self.apply_events(item["cycle"])
            ep, lk = item["epoch"], item["lock"]
            out = self.engine.process(ep, lk)
            self.results.append((ep, lk, out))
            self.want_records[ep["chan"]].append((item, out["record"]))
            if out["update"] is not None:
                self.want_updates[ep["chan"]].append((ep["epoch_idx"], out["update"],
                                                      out["trace"]))
                self.model_updates += 1
        self.done_epochs = len(log.epochs)

    def check(self, log) -> None:
        """Compare the records and updates seen since the last call."""
        self.model_epochs(log)
        order = log.epochs
        for n, item in enumerate(log.records[self.done_records:], self.done_records):
            rec = item["rec"]
            chan = rec["epoch"]["chan"]
            idx = rec["epoch"]["epoch_idx"]
            assert n < len(order), f"record {n} (channel {chan}) without an epoch taken"
            taken = order[n]["epoch"]
            assert (taken["chan"], taken["epoch_idx"]) == (chan, idx), \
                f"record {n} is channel {chan} epoch {idx}, but epoch {n} taken was channel " \
                f"{taken['chan']} epoch {taken['epoch_idx']}"
            assert self.want_records[chan], f"record of channel {chan} the model does not expect"
            src, want = self.want_records[chan].pop(0)
            assert rec["epoch"] == src["epoch"], \
                f"record {n} (channel {chan} epoch {idx}): the epoch fields changed: " \
                f"{diff(rec['epoch'], src['epoch'])}"
            for name in REC_FIELDS:
                w = want[name]
                assert w is not None, f"channel {chan}: the model does not know {name}"
                assert rec[name] == w, \
                    f"channel {chan} epoch {idx}: record {name} = {rec[name]:#x}, model {w:#x}"
            for name in LOCK_FIELDS:
                got, w = rec["lock"][name], want["lock"][name] & field_mask(name)
                assert got == w, \
                    f"channel {chan} epoch {idx}: record lock.{name} = {got:#x}, model {w:#x}"
            self.checked_records += 1
        self.done_records = len(log.records)
        for item in log.updates[self.done_updates:]:
            upd = item["upd"]
            chan = upd["chan"]
            assert item["lane"] == chan % self.nl, \
                f"update of channel {chan} on lane {item['lane']}"
            assert self.want_updates[chan], \
                f"update {fmt(upd)} of channel {chan} where the model writes none"
            idx, want, trace = self.want_updates[chan].pop(0)
            for name in ("target_epoch", "gen", "code_rate", "carr_rate"):
                if want[name] is None:
                    continue            # a hold update before any update since reset
                assert upd[name] == want[name], \
                    f"channel {chan} epoch {idx}: update {name} = {upd[name]:#x}, model " \
                    f"{want[name]:#x}; update {fmt(upd)}, model {fmt(want)}; model trace " \
                    f"{short(trace)}; set {trace.get('set')}: " \
                    f"{self.engine.coefs[trace['set']] if 'set' in trace else None}"
            self.checked_updates += 1
        self.done_updates = len(log.updates)

    def final(self, log) -> None:
        """At the end: every epoch has its record and every expected update came."""
        self.check(log)
        missing_r = {c: len(v) for c, v in self.want_records.items() if v}
        missing_u = {c: len(v) for c, v in self.want_updates.items() if v}
        assert not missing_r, f"records missing per channel: {missing_r}"
        assert not missing_u, f"updates missing per channel: {missing_u}"


def field_mask(name):
    return {"status": 0xFF, "cn0": 0xFFFF, "sym_soft": 0xFFFF,
            "carr_corr": 0xFFFF_FFFF}.get(name, 1)


def diff(a: dict, b: dict) -> dict:
    return {k: (a.get(k), b.get(k)) for k in set(a) | set(b) if a.get(k) != b.get(k)}


def fmt(upd):
    def word(x):
        return "unknown" if x is None else f"{x:#010x}"
    return (f"(chan {upd['chan']}, gen {upd.get('gen', 0)}, target {upd['target_epoch']}, "
            f"code {word(upd['code_rate'])}, carr {word(upd['carr_rate'])})")


def short(trace: dict) -> dict:
    """The model's intermediate values of an epoch, without the bulky ones."""
    return {k: v for k, v in trace.items() if not isinstance(v, (list, dict))}
