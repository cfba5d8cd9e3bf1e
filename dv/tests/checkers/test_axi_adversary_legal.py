"""The adversarial AXI4 subordinate of the memory agent (dv/agents/axi_mem/) is a legal
subordinate and uses the orderings it claims, against an independent manager.

cocotbext-axi's AxiMaster drives four IDs at once (writes and reads of random length and
alignment, some across 4 KiB, which the master splits) against AxiAdversary with the
"adversarial" profile and random SLVERR and DECERR; acg_axi_checker watches every handshake
(W before AW, B only after AW and the last W beat with a matching ID, R per ID in order with
RLAST on the last beat). Every read of a range whose writes all answered OKAY returns what was
written, and every response the master receives is the one the subordinate chose. The
subordinate's statistics must show each freedom used: AW accepted after all and after some of
its W beats, write responses overtaking older bursts of other IDs, read bursts of different
IDs interleaved, errors given.
"""

import logging
import random

import cocotb
from cocotb.triggers import ClockCycles, Combine
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.memory import Memory

from agents.axi_mem.axi_adversary import AxiAdversary
from agents.axi_mem.axi_mem_cfg import profile
from agents.axi_mem.error_plan import ErrorPlan
from axi_violations import SIGNALS
from checker_drive import reset, start_watchdog, zero_inputs
from env.common.signal_view import PortView

MEM_BYTES = 2**16


@cocotb.test()
async def test_axi_adversary_legal(dut):
    """Four IDs of random traffic through the adversarial subordinate pass the checker."""
    rng = random.Random(23)
    start_watchdog(dut.clk_o, 400000)
    zero_inputs(dut, SIGNALS, "m_axi_")
    bus = AxiBus.from_prefix(PortView(dut), "m_axi")
    master = AxiMaster(bus, dut.clk_o, dut.rst_ni, reset_active_level=False)
    for iface in (master.write_if, master.read_if):
        iface.log.setLevel(logging.WARNING)
    cfg = profile("adversarial").replace(write_error_rate=0.05, read_error_rate=0.05)
    plan = ErrorPlan(random.Random(5), cfg)
    memory = Memory(size=MEM_BYTES)
    mem = AxiAdversary(bus, dut.clk_o, dut.rst_ni, cfg, memory, plan, random.Random(7),
                       logging.getLogger("adversary"))
    cocotb.start_soon(mem.start())
    await reset(dut, dut.clk_o)
    counts = {"writes": 0, "reads": 0, "checked": 0, "errors": 0}

    async def one_stream(ident, base):
        for _ in range(16):
            addr = base + rng.randrange(0, 0x3000)
            data = bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 600)))
            given = len(plan.given)
            wr = await master.write(addr, data, awid=ident)
            counts["writes"] += 1
            mine = [g for g in plan.given[given:] if g.write and g.id == ident]
            if int(wr.resp):
                counts["errors"] += 1
                assert mine, f"ID {ident}: write answered {wr.resp} with no error given"
                continue
            got = await master.read(addr, len(data), arid=ident)
            counts["reads"] += 1
            if int(got.resp):
                counts["errors"] += 1
                continue
            assert got.data == data, f"ID {ident}: read back differs at {addr:#x}"
            counts["checked"] += 1

    await Combine(*(cocotb.start_soon(one_stream(i, i * 0x4000)) for i in range(4)))
    await ClockCycles(dut.clk_o, 20)
    stats = mem.stats
    dut._log.info(f"adversary: {counts}, {dict(stats)}")
    assert not mem.violations, mem.violations[0]
    for key in ("aw_after_whole_w", "aw_after_some_w", "b_reordered", "r_interleaved"):
        assert stats[key] > 0, f"the subordinate never used {key}: {dict(stats)}"
    assert counts["checked"] >= 30 and counts["errors"] > 0, counts
