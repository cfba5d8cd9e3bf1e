"""Scoreboard of the lock unit: every output against the reference model (acg_model.lock), per
channel in epoch order, from analysis FIFOs fed by the monitor.

The model processes the epochs the design took (in the order the lanes offered them) channel
by channel; across channels the order in which outputs leave is the design's arbitration and is
not part of the contract, so expected values are matched per channel. Checked: one output per
epoch taken, per channel in the order taken, the epoch unchanged, every lock_info_t field equal
to the model's; nothing left over at the end. A mismatch is reported with the channel, the
epoch index, the field and both values. The lock-change events are collected with their cycles
for the tests that check them (their timing is stated in cycles, which the model does not
have)."""

from __future__ import annotations

from collections import defaultdict

import pyuvm

from env.lock.lock_structs import INFO_FIELDS, LOCK_STATUS


class LockScoreboard(pyuvm.uvm_component):
    """Attribute model: the lock unit model (process(epoch) -> lock_info_t dict), set by the
    test. add_event(cycle, fn) runs fn in the model after every epoch taken at or before cycle
    and before every later one (a register write while epochs flow)."""

    def build_phase(self):
        self.epoch_fifo = pyuvm.uvm_tlm_analysis_fifo("epoch_fifo", self)
        self.out_fifo = pyuvm.uvm_tlm_analysis_fifo("out_fifo", self)
        self.evt_fifo = pyuvm.uvm_tlm_analysis_fifo("evt_fifo", self)
        self.reset_fifo = pyuvm.uvm_tlm_analysis_fifo("reset_fifo", self)
        self.model = None
        self.want = defaultdict(list)      # chan -> [(taken item, model info)] not yet seen
        self.taken = []                    # every epoch taken (monitor items)
        self.outputs = defaultdict(list)   # chan -> [(epoch, lock)] of the design, in order
        self.out_cycles = defaultdict(list)    # chan -> output cycles, in order
        self.taken_cycles = defaultdict(list)  # chan -> intake cycles, in order
        self.order = []                    # (chan, epoch_idx) of every epoch taken, in order
        self.out_seen = 0
        self.expected = defaultdict(list)  # chan -> [model info] in order
        self.events = []                   # cycles of evt_lock_o pulses
        self.resets = []                   # cycles of reset releases
        self.checked = 0
        self.pending_events = []
        self.plant = None                  # callable(chan, epoch, info) -> info (fires test)

    def add_event(self, cycle: int, fn) -> None:
        self.pending_events.append((cycle, fn))
        self.pending_events.sort(key=lambda ev: ev[0])

    def _apply_events(self, before_cycle: int) -> None:
        while self.pending_events and self.pending_events[0][0] < before_cycle:
            self.pending_events.pop(0)[1]()

    @staticmethod
    def _drain(fifo):
        while True:
            ok, item = fifo.try_get()
            if not ok:
                return
            yield item

    def check(self) -> None:
        """Model the epochs taken and compare the outputs seen since the last call."""
        for item in self._drain(self.reset_fifo):
            self.resets.append(item["cycle"])
        for item in self._drain(self.evt_fifo):
            self.events.append(item["cycle"])
        for item in self._drain(self.epoch_fifo):
            self._apply_events(item["cycle"])
            ep = item["epoch"]
            info = self.model.process(ep)
            if self.plant is not None:
                info = self.plant(ep["chan"], ep, dict(info))
            self.taken.append(item)
            self.taken_cycles[ep["chan"]].append(item["cycle"])
            self.order.append((ep["chan"], ep["epoch_idx"]))
            self.want[ep["chan"]].append((item, info))
            self.expected[ep["chan"]].append(info)
        for item in self._drain(self.out_fifo):
            self._compare(item)

    def _compare(self, item) -> None:
        ep = item["epoch"]
        lock = item["lock"]
        chan = ep["chan"]
        assert self.want[chan], \
            f"output of channel {chan} epoch {ep['epoch_idx']} without an epoch taken"
        n = self.out_seen
        assert n < len(self.order) and self.order[n] == (chan, ep["epoch_idx"]), \
            f"output {n} is channel {chan} epoch {ep['epoch_idx']}, but epoch {n} taken was " \
            f"{self.order[n] if n < len(self.order) else 'none'}: not in the order taken"
        self.out_seen += 1
        src, want = self.want[chan].pop(0)
        where = f"channel {chan} epoch {ep['epoch_idx']} (cycle {item['cycle']})"
        assert ep == src["epoch"], \
            f"{where}: the epoch changed: {diff_fields(ep, src['epoch'])}"
        for name in INFO_FIELDS:
            got, exp = lock[name], want[name]
            if got != exp:
                if name == "status":
                    raise AssertionError(
                        f"{where}: status {fmt_status(got)}, model {fmt_status(exp)}")
                raise AssertionError(f"{where}: {name} = {got}, model {exp}")
        self.outputs[chan].append((ep, lock))
        self.out_cycles[chan].append(item["cycle"])
        self.checked += 1

    def outstanding(self) -> int:
        return sum(len(v) for v in self.want.values())

    def final(self) -> None:
        self.check()
        missing = {c: len(v) for c, v in self.want.items() if v}
        assert not missing, f"outputs missing per channel: {missing}"
        self._check_in_flight()

    def _check_in_flight(self) -> None:
        """At most one epoch of a channel in the unit: each epoch taken after the channel's
        previous output (cycles since the last reset)."""
        for chan, outs in self.out_cycles.items():
            taken = self.taken_cycles[chan]
            for n in range(min(len(outs), len(taken) - 1)):
                assert taken[n + 1] > outs[n], \
                    f"channel {chan}: an epoch taken at cycle {taken[n + 1]} while the one " \
                    f"taken at {taken[n]} was still in the unit (out at {outs[n]})"

    def forget(self) -> None:
        """A reset of the unit: epochs taken but not yet out are lost with it. The cycles
        before it are checked for the in-flight rule here and then dropped: the harness's
        cycle counter restarts at the reset, so they are not compared with later ones."""
        self.check()
        self.want.clear()
        self.order = self.order[:self.out_seen]
        for chan in list(self.taken_cycles):
            self.taken_cycles[chan] = self.taken_cycles[chan][:len(self.out_cycles[chan])]
        self._check_in_flight()
        self.taken_cycles.clear()
        self.out_cycles.clear()


def fmt_status(word: int) -> str:
    st = LOCK_STATUS.unpack(word)
    names = [n for n in ("opt_lock", "pess_lock", "code_lock", "cn0_valid", "bit_sync",
                         "false_lock") if st[n]]
    return f"{word:#04x} ({' '.join(names) or 'none'})"


def diff_fields(a: dict, b: dict) -> str:
    return ", ".join(f"{k} {a.get(k)} (taken {b.get(k)})" for k in sorted(set(a) | set(b))
                     if a.get(k) != b.get(k))
