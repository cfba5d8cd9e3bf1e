"""Configuration of the harness under test: which shipped configuration it was built with and
the clock periods it runs at."""

from __future__ import annotations

import dataclasses

import cocotb

import acg_model.params as mp

DEFAULT_PERIODS_PS = {"core": 2444, "bus": 2500, "rf": 12219}


@dataclasses.dataclass
class TbConfig:
    """The configuration fields of the model's params plus the harness clock periods."""

    name: str
    cfg: dict
    core_ps: int
    bus_ps: int
    rf_ps: list

    @classmethod
    def from_dut(cls, dut, num_ports: int | None = None) -> "TbConfig":
        """+acg_cfg=NAME selects the configuration; without it the number of sample clocks of
        the harness tells (four ports: handset, one: wearable)."""
        name = cocotb.plusargs.get("acg_cfg")
        if name is None:
            ports = num_ports if num_ports is not None else len(dut.rf_clk_o)
            name = "handset" if ports == mp.CFG_HANDSET["num_ports"] else "wearable"
        if name not in mp.CONFIGS:
            raise ValueError(f"unknown configuration {name!r}")
        cfg = dict(mp.CONFIGS[name])

        def period(key: str, default: int) -> int:
            return int(cocotb.plusargs.get(f"{key}_period_ps", default))

        rf = [period(f"rf{p}", DEFAULT_PERIODS_PS["rf"]) for p in range(cfg["num_ports"])]
        return cls(name=name, cfg=cfg, core_ps=period("core", DEFAULT_PERIODS_PS["core"]),
                   bus_ps=period("bus", DEFAULT_PERIODS_PS["bus"]), rf_ps=rf)
