"""Configuration of the AXI4 memory agent: which subordinate answers (the cooperative AxiRam or
the adversarial model), the orderings the adversarial model uses, its latency distributions,
its withholding of ready and valid, and its random error rates. Chosen error bursts are planned
through the agent (ErrorPlan), not here.

Orderings (all legal for an AXI4 subordinate, AMBA AXI Protocol Specification, "Dependencies
between channel handshake signals" and "Transaction ordering"):

* aw_order "free": AWREADY independent of W; "after_wvalid": AWREADY only once WVALID of the
  burst's first beat has been seen; "after_wlast": AWREADY only once every W beat of the burst
  has been accepted (all data before the address); "mixed": one of the three per burst.
* b_order "in_order": write responses in completion order; "random": any ID whose oldest
  response is due; "youngest": the most recently completed ID first (the most reordering).
  Responses of one ID always stay in order.
* r_interleave: read beats of bursts of different IDs interleaved beat by beat (bursts of one
  ID in order, never interleaved).

Latencies in bus cycles: b_latency from the later of the AW and last-W handshakes to the B
handshake (at least 1); r_latency from the AR handshake to the first R beat; r_gap idle cycles
before each later beat. busy: per channel, the chance that a cycle withholds AWREADY, WREADY or
ARREADY, or holds back BVALID or RVALID.
"""

from __future__ import annotations

import dataclasses

from agents.axi_mem.latency import Latency

AW_ORDERS = ("free", "after_wvalid", "after_wlast", "mixed")
B_ORDERS = ("in_order", "random", "youngest")
CHANNELS = ("aw", "w", "b", "ar", "r")


@dataclasses.dataclass(frozen=True)
class AxiMemCfg:
    name: str = "plain"
    adversarial: bool = False
    aw_order: str = "free"
    b_order: str = "in_order"
    b_latency: Latency = Latency(1, 1)
    r_latency: Latency = Latency(1, 1)
    r_gap: Latency = Latency(0, 0)
    r_interleave: bool = False
    busy: tuple = ()                    # ((channel, probability), ...)
    write_error_rate: float = 0.0       # chance that a write burst answers an error
    read_error_rate: float = 0.0        # chance that a read burst answers an error
    error_resps: tuple = (2, 3)         # SLVERR, DECERR, drawn at random
    error_ids: tuple | None = None      # write IDs random errors may hit (None: any)
    read_error_beats: str = "all"       # "all" or "some" beats of a failing read burst
    max_writes: int | None = None       # write bursts accepted and not answered, at most
    max_reads: int | None = None        # read bursts accepted and not finished, at most

    def __post_init__(self):
        if self.aw_order not in AW_ORDERS:
            raise ValueError(f"aw_order {self.aw_order!r}")
        if self.b_order not in B_ORDERS:
            raise ValueError(f"b_order {self.b_order!r}")
        if self.read_error_beats not in ("all", "some"):
            raise ValueError(f"read_error_beats {self.read_error_beats!r}")
        for channel, prob in self.busy:
            if channel not in CHANNELS or not 0 <= prob < 1:
                raise ValueError(f"busy {channel} {prob}")

    def busy_of(self, channel: str) -> float:
        return dict(self.busy).get(channel, 0.0)

    def replace(self, **changes) -> "AxiMemCfg":
        return dataclasses.replace(self, **changes)

    def describe(self) -> str:
        if not self.adversarial:
            return f"{self.name}: cocotbext-axi AxiRam"
        busy = ", ".join(f"{c} {p:.2f}" for c, p in self.busy) or "none"
        return (f"{self.name}: AW {self.aw_order}, B {self.b_order} latency {self.b_latency}, "
                f"R latency {self.r_latency} gap {self.r_gap}"
                f"{' interleaved' if self.r_interleave else ''}, busy {busy}, error rates "
                f"write {self.write_error_rate} read {self.read_error_rate}")


_ADV = AxiMemCfg(name="adversarial", adversarial=True)

PROFILES = {
    # The cooperative memory: one burst at a time, AW before W, responses in order.
    "plain": AxiMemCfg(),
    # Every ordering at random with long-tailed latencies and withholding on every channel.
    "adversarial": _ADV.replace(
        aw_order="mixed", b_order="random",
        b_latency=Latency(1, 48, tail_prob=0.1, tail_lo=150, tail_hi=400),
        r_latency=Latency(1, 40, tail_prob=0.1, tail_lo=100, tail_hi=250),
        r_gap=Latency(0, 3), r_interleave=True,
        busy=(("aw", 0.3), ("w", 0.25), ("b", 0.15), ("ar", 0.3), ("r", 0.15))),
    # AWREADY only after the burst's WVALID.
    "aw_after_wvalid": _ADV.replace(name="aw_after_wvalid", aw_order="after_wvalid",
                                    b_latency=Latency(1, 8), r_latency=Latency(1, 8)),
    # Every W beat of a burst accepted before its AW.
    "w_before_aw": _ADV.replace(name="w_before_aw", aw_order="after_wlast",
                                b_latency=Latency(1, 8), r_latency=Latency(1, 8)),
    # Write responses reordered across IDs as far as AXI4 allows.
    "b_reorder": _ADV.replace(name="b_reorder", b_order="youngest",
                              b_latency=Latency(1, 160, tail_prob=0.2, tail_lo=200, tail_hi=320),
                              r_latency=Latency(1, 40), r_gap=Latency(0, 2),
                              busy=(("w", 0.1),)),
    # Long pipelined latencies: many bursts in flight at once.
    "long_latency": _ADV.replace(name="long_latency", aw_order="mixed", b_order="random",
                                 b_latency=Latency(200, 600), r_latency=Latency(100, 300),
                                 r_gap=Latency(0, 6), r_interleave=True,
                                 busy=(("w", 0.05), ("aw", 0.1))),
    # Write responses 150 to 400 bus cycles after the burst, in order, nothing else withheld:
    # a quiesce's flush waits for them (power control tests of an errored burst).
    "b_late": _ADV.replace(name="b_late", b_latency=Latency(150, 400), r_latency=Latency(1, 4)),
    # The specification's interconnect for the utilization target: a fixed write-response
    # latency of 256 bus cycles, responses in order, AWREADY and WREADY not withheld.
    "latency256": _ADV.replace(name="latency256", b_latency=Latency.fixed(256),
                               r_latency=Latency(1, 4)),
}


def profile(name: str) -> AxiMemCfg:
    if name not in PROFILES:
        raise ValueError(f"memory profile {name!r}: one of {', '.join(PROFILES)}")
    return PROFILES[name]
