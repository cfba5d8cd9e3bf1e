"""The cooperative AXI4 subordinate of the memory agent: cocotbext-axi's AxiRam, which serves
one write burst at a time in AW order (AW, its beats, then its B) and one read burst at a time,
with pause generators per channel and the agent's ErrorPlan hooked into it: a write burst
planned to fail writes nothing and answers SLVERR or DECERR on B, a read burst planned to fail
answers it on every beat (data zero)."""

from __future__ import annotations

import collections
import logging

from cocotbext.axi import AxiRam

CHANNEL_NAMES = ("aw", "w", "b", "ar", "r")


class AxiRamResponder:
    def __init__(self, bus, clock, reset, size: int, plan):
        self.plan = plan
        self.ram = AxiRam(bus, clock, reset, reset_active_level=False, size=size)
        self.mem = self.ram
        for iface in (self.ram.write_if, self.ram.read_if):
            iface.log.setLevel(logging.WARNING)
        for chan in self.channels().values():
            chan.log.setLevel(logging.WARNING)
        self.violations: list[str] = []
        self.stats = collections.Counter()
        self.read_beat_resp = collections.defaultdict(collections.deque)
        self._write_error = None
        self._read_error = None
        self._hook()

    async def start(self) -> None:
        """AxiRam starts itself with its reset."""

    def apply_cfg(self, cfg) -> None:
        self.plan.cfg = cfg

    def channels(self) -> dict:
        wr = self.ram.write_if
        rd = self.ram.read_if
        return {"aw": wr.aw_channel, "w": wr.w_channel, "b": wr.b_channel,
                "ar": rd.ar_channel, "r": rd.r_channel}

    def set_pause(self, channel: str, generator) -> None:
        chan = self.channels()[channel]
        if generator is None:
            # Clearing the generator leaves the channel's pause at its last value: release it.
            chan.clear_pause_generator()
            chan.pause = False
        else:
            chan.set_pause_generator(generator)

    def _hook(self) -> None:
        wr = self.ram.write_if
        rd = self.ram.read_if
        aw_recv = wr.aw_channel.recv
        ar_recv = rd.ar_channel.recv
        base_write = wr._write
        base_read = rd._read
        b_send = wr.b_channel.send
        r_send = rd.r_channel.send
        lanes = wr.byte_lanes
        me = self

        # AxiRam takes one AW, its beats and sends its B before the next AW, so one flag per
        # direction carries the decision from the address to the data and the response.
        async def aw_recv_hook():
            aw = await aw_recv()
            me._write_error = me.plan.decide(True, int(aw.awid), int(aw.awaddr),
                                             int(aw.awlen) + 1, lanes)
            return aw

        async def write_hook(address, data):
            if me._write_error is None:
                await base_write(address, data)

        async def b_send_hook(b):
            if me._write_error is not None:
                b.bresp = me._write_error
                me._write_error = None
            await b_send(b)

        async def ar_recv_hook():
            ar = await ar_recv()
            beats = int(ar.arlen) + 1
            addr = int(ar.araddr)
            me._read_error = me.plan.decide(False, int(ar.arid), addr, beats, lanes)
            word = addr // lanes * lanes
            for n in range(beats):
                me.read_beat_resp[word + lanes * n].append(
                    0 if me._read_error is None else int(me._read_error))
            return ar

        async def read_hook(address, length):
            if me._read_error is not None:
                return bytes(length)
            return await base_read(address, length)

        async def r_send_hook(r):
            if me._read_error is not None:
                r.rresp = me._read_error
                if int(r.rlast):
                    me._read_error = None
            await r_send(r)

        wr.aw_channel.recv = aw_recv_hook
        wr._write = write_hook
        wr.b_channel.send = b_send_hook
        rd.ar_channel.recv = ar_recv_hook
        rd._read = read_hook
        rd.r_channel.send = r_send_hook
