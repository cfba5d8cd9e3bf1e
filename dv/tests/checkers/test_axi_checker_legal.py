"""acg_axi_checker accepts legal AXI4 traffic (no false alarm).

cocotbext-axi's AxiMaster and AxiRam talk through the harness ports with random back-pressure
on every channel: bursts of random length, alignment and ID, some across 4 KiB boundaries (the
master splits them), several in flight. Every read must return what was written.
"""

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine
from cocotbext.axi import AxiBus, AxiMaster, AxiRam

from axi_violations import SIGNALS
from checker_drive import reset, start_watchdog, zero_inputs
from env.common.signal_view import PortView

MEM_BYTES = 2**16


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


@cocotb.test()
async def test_axi_checker_legal(dut):
    """Random bursts with back-pressure pass the checker and read back correctly."""
    rng = random.Random(11)
    start_watchdog(dut.clk_o, 200000)
    zero_inputs(dut, SIGNALS, "m_axi_")
    bus = AxiBus.from_prefix(PortView(dut), "m_axi")
    master = AxiMaster(bus, dut.clk_o, dut.rst_ni, reset_active_level=False)
    ram = AxiRam(bus, dut.clk_o, dut.rst_ni, reset_active_level=False, size=MEM_BYTES)
    for channel in (master.write_if.aw_channel, master.write_if.w_channel,
                    master.read_if.ar_channel, ram.write_if.aw_channel, ram.write_if.w_channel,
                    ram.write_if.b_channel, ram.read_if.ar_channel, ram.read_if.r_channel):
        channel.set_pause_generator(pause_pattern(rng, 0.25))
    await reset(dut, dut.clk_o)

    async def one_stream(ident, base):
        for _ in range(12):
            addr = base + rng.randrange(0, 0x3000)
            data = bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 600)))
            await master.write(addr, data, awid=ident)
            got = await master.read(addr, len(data), arid=ident)
            assert got.data == data, f"ID {ident}: read back differs at {addr:#x}"

    await Combine(*(cocotb.start_soon(one_stream(i, i * 0x4000)) for i in range(3)))
    await ClockCycles(dut.clk_o, 10)
