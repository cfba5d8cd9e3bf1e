"""Scoreboard of the tracking-loop engine: every record and loop update against the reference
model (acg_model.loop.LoopEngine), per channel in epoch order.

The model processes the epochs the design took (log E lines) channel by channel in the order
the lane offered them; across channels the processing order is the design's arbitration and is
not part of the contract, so expected values are matched per channel. Checked: one record per
epoch taken, records in the order the epochs were taken, each record's epoch unchanged and its
loop fields equal to the model's; per channel, the updates in order with the model's values on
the lane c mod num_lanes; no update where the model writes none.
"""

from __future__ import annotations

from collections import defaultdict

REC_FIELDS = ("band", "pll_disc", "fll_disc", "dll_disc", "lock")


class LoopScoreboard:
    def __init__(self, engine, num_lanes):
        self.engine = engine
        self.nl = num_lanes
        self.done_epochs = 0       # log epochs already modelled
        self.done_records = 0
        self.done_updates = 0
        self.want_records = defaultdict(list)   # chan -> expected records not yet seen
        self.want_updates = defaultdict(list)   # chan -> expected updates not yet seen
        self.results = []          # (epoch, model output) in the order taken
        self.checked_records = 0
        self.checked_updates = 0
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
            ep = item["epoch"]
            out = self.engine.process(ep)
            self.results.append((ep, out))
            self.want_records[ep["chan"]].append((item, out["record"]))
            if out["update"] is not None:
                self.want_updates[ep["chan"]].append(out["update"])
        self.done_epochs = len(log.epochs)

    def check(self, log) -> None:
        """Compare the records and updates seen since the last call."""
        self.model_epochs(log)
        order = log.epochs
        for n, item in enumerate(log.records[self.done_records:], self.done_records):
            rec = item["rec"]
            chan = rec["epoch"]["chan"]
            assert n < len(order), f"record {n} (channel {chan}) without an epoch taken"
            taken = order[n]["epoch"]
            assert (taken["chan"], taken["epoch_idx"]) == (chan, rec["epoch"]["epoch_idx"]), \
                f"record {n} is channel {chan} epoch {rec['epoch']['epoch_idx']}, but epoch " \
                f"{n} taken was channel {taken['chan']} epoch {taken['epoch_idx']}"
            assert self.want_records[chan], f"record of channel {chan} the model does not expect"
            src, want = self.want_records[chan].pop(0)
            assert rec["epoch"] == src["epoch"], \
                f"record {n} (channel {chan}): the epoch fields changed: {rec['epoch']} " \
                f"against the epoch taken {src['epoch']}"
            for name in REC_FIELDS:
                w = want[name]
                assert w is not None, f"channel {chan}: the model does not know {name}"
                assert rec[name] == w, \
                    f"record {n} (channel {chan} epoch {rec['epoch']['epoch_idx']}): " \
                    f"{name} = {rec[name]:#x}, model {w:#x}"
            self.checked_records += 1
        self.done_records = len(log.records)
        for item in log.updates[self.done_updates:]:
            upd = item["upd"]
            chan = upd["chan"]
            assert item["lane"] == chan % self.nl, \
                f"update of channel {chan} on lane {item['lane']}"
            assert self.want_updates[chan], \
                f"update {upd} of channel {chan} where the model writes none"
            want = self.want_updates[chan].pop(0)
            assert upd == want, f"channel {chan}: update {fmt(upd)}, model {fmt(want)}"
            self.checked_updates += 1
        self.done_updates = len(log.updates)

    def final(self, log) -> None:
        """At the end: every epoch has its record and every expected update came."""
        self.check(log)
        missing_r = {c: len(v) for c, v in self.want_records.items() if v}
        missing_u = {c: len(v) for c, v in self.want_updates.items() if v}
        assert not missing_r, f"records missing per channel: {missing_r}"
        assert not missing_u, f"updates missing per channel: {missing_u}"
        assert len(log.stored) == len(log.updates), \
            f"{len(log.stored)} upd_stored pulses for {len(log.updates)} updates"


def fmt(upd):
    return (f"(chan {upd['chan']}, target {upd['target_epoch']}, code {upd['code_rate']:#010x}, "
            f"carr {upd['carr_rate']:#010x})")
