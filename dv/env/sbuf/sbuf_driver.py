"""Cycle driver and checker of the sample-buffer unit harness: the band writer and every read
port in one loop per clock cycle (inputs driven on the falling edge, handshakes decided in the
read-only phase that follows, which is what the next rising edge takes).

Write side: words queued by the test are written one per `interval` cycles (1 = back to back);
the samples written are kept by absolute index, the reference for every read.
Read side, per port: requests queued by the test are presented in order; responses are taken
with a random ready pattern and checked. The status of a group is decided by the design when it
reads the RAM, at some write index between the one seen at the request and the one seen at the
response (plus one word in flight), so a status is accepted if the model gives it for a write
index in that window; an SbufOk group must hold exactly the samples written at its indices
(never stale data), any other group reads as zero; tags, last and the group count are exact.
"""

from __future__ import annotations

import collections
import random

import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import acg_model.params as mp
from acg_model import read_status, unpack_words
from env.sbuf import sbuf_types as st
from env.sbuf.port_state import PortState
from env.sbuf.sbuf_burst import Burst

# Responses of an aborted burst that may still arrive after the abort: the groups already in the
# read port's skid buffer (the sample buffer's unit page, read engine).
ABORT_TAIL_MAX = 2
# The write index follows the writer within this many cycles (the write reaches the RAM, then
# the status updates): a writer that stalled would fall behind without bound.
WR_IDX_LAG_CYCLES = 4


class SbufDriver(pyuvm.uvm_component):
    """ConfigDB: "dut", "sbuf_cfg" (the model's configuration dict), "seed"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        cfg = cdb.get(self, "", "sbuf_cfg")
        seed = cdb.get(self, "", "seed")
        self.comp_bits = cfg["sbuf_comp_bits"]
        self.lane = cfg["lane_samples"]
        self.words = cfg["sbuf_words"]
        self.num_ports = cfg["num_lanes"] + 2
        self.rng = random.Random(seed)
        self.ports = [PortState(p, random.Random(seed + 17 * p)) for p in range(self.num_ports)]
        self.wr_queue: collections.deque = collections.deque()
        self.interval = 1
        self.hist_i = np.zeros(0, dtype=np.int64)
        self.hist_q = np.zeros(0, dtype=np.int64)
        self.written = 0
        self.cycle = 0
        self.errors: list[str] = []
        self.band_run = 0
        self.wr_idx = 0
        self.running = False
        self._wr_wait = 0
        self._sos_next = False
        self._wr_synced = False
        self._written_log: collections.deque = collections.deque(maxlen=WR_IDX_LAG_CYCLES + 1)
        self.wr_checked = 0

    # ---- Test interface ------------------------------------------------------------------------
    def start_band(self) -> None:
        """Band start: the history restarts, the next word carries sos."""
        self.band_run = 1
        self.hist_i = np.zeros(0, dtype=np.int64)
        self.hist_q = np.zeros(0, dtype=np.int64)
        self.written = 0
        self._sos_next = True
        self._wr_synced = False
        self._written_log.clear()

    def stop_band(self) -> None:
        self.band_run = 0

    def queue_words(self, words) -> None:
        self.wr_queue.extend(int(w) for w in words)

    def request(self, port: int, start: int, groups: int, tag: int) -> None:
        self.ports[port].pending.append(Burst(start, groups, tag))

    def abort(self, port: int) -> None:
        self.ports[port].abort_next = True

    def idle(self, port: int) -> bool:
        state = self.ports[port]
        return not state.pending and not state.in_flight

    def error(self, text: str) -> None:
        if len(self.errors) < 20:
            self.logger.error(text)
        self.errors.append(text)

    # ---- Checks --------------------------------------------------------------------------------
    def allowed_status(self, burst: Burst, first: int, last: int, w_hi: int) -> set:
        allowed = set()
        w = burst.w_lo
        while w <= w_hi + mp.SBUF_WORD_SAMPLES:
            allowed.add(read_status(first, last, w, self.words))
            w += mp.SBUF_WORD_SAMPLES
        if burst.not_running_seen or not self.running:
            allowed.add(mp.SBUF_DISABLED)
        return allowed

    def check_rsp(self, state: PortState, rsp: st.ReadRsp) -> None:
        while state.in_flight and state.in_flight[0].aborted and rsp.tag != state.in_flight[0].tag:
            state.in_flight.pop(0)
        if not state.in_flight:
            self.error(f"port {state.index}: response without a request")
            return
        burst = state.in_flight[0]
        if rsp.tag != burst.tag:
            self.error(f"port {state.index}: tag {rsp.tag}, burst has {burst.tag}")
            return
        g = burst.next_group
        first = burst.start + g * self.lane
        last = first + self.lane - 1
        allowed = self.allowed_status(burst, first, last, self.wr_idx)
        where = f"port {state.index} burst {burst.start}+{g}"
        if rsp.status not in allowed:
            self.error(f"{where}: status {rsp.status}, model allows {sorted(allowed)}")
        elif rsp.status == mp.SBUF_OK:
            if last >= len(self.hist_i):
                self.error(f"{where}: SbufOk for samples not written yet")
            else:
                want_i = self.hist_i[first:last + 1].tolist()
                want_q = self.hist_q[first:last + 1].tolist()
                if rsp.i != want_i or rsp.q != want_q:
                    self.error(f"{where}: samples {list(zip(rsp.i, rsp.q))}, written "
                               f"{list(zip(want_i, want_q))}")
        elif any(rsp.i) or any(rsp.q):
            self.error(f"{where}: status {rsp.status} with nonzero samples")
        state.checked[rsp.status] += 1
        if burst.aborted:
            burst.tail += 1
            state.dropped += 1
            if burst.tail > ABORT_TAIL_MAX:
                self.error(f"port {state.index}: {burst.tail} responses after the abort")
        if rsp.last != (g == burst.groups - 1):
            self.error(f"{where}: last = {rsp.last} on group {g} of {burst.groups}")
        burst.next_group += 1
        if rsp.last or burst.next_group == burst.groups:
            state.in_flight.pop(0)

    def check_wr_idx(self) -> None:
        """The writer is never stalled: once the band start has reached the status (wr_idx back
        within the words written), wr_idx never exceeds the samples written and is never older
        than the samples written WR_IDX_LAG_CYCLES cycles before."""
        self._written_log.append(self.written)
        if not self.band_run:
            return
        now = 8 * self.written
        if not self._wr_synced:
            self._wr_synced = self.written > 0 and self.wr_idx <= now
            if not self._wr_synced:
                return
        full = len(self._written_log) == self._written_log.maxlen
        oldest = 8 * self._written_log[0] if full else 0
        if self.wr_idx > now or self.wr_idx < oldest:
            self.error(f"cycle {self.cycle}: wr_idx {self.wr_idx} with {now} samples written "
                       f"({oldest} written {WR_IDX_LAG_CYCLES} cycles before)")
        self.wr_checked += 1

    # ---- Cycle loop ----------------------------------------------------------------------------
    def _drive(self) -> None:
        dut = self.dut
        dut.band_run_i.value = self.band_run
        wr_valid = 0
        if self.wr_queue and self._wr_wait == 0:
            word = self.wr_queue.popleft()
            dut.wr_word_i.value = word
            dut.wr_sos_i.value = int(self._sos_next)
            self._sos_next = False
            i, q = unpack_words([word], self.comp_bits)
            self.hist_i = np.concatenate((self.hist_i, i))
            self.hist_q = np.concatenate((self.hist_q, q))
            self.written += 1
            wr_valid = 1
            self._wr_wait = self.interval - 1
        elif self._wr_wait:
            self._wr_wait -= 1
        dut.wr_valid_i.value = wr_valid
        req_valid = 0
        req = 0
        rsp_ready = 0
        abort = 0
        for state in self.ports:
            if state.pending:
                req_valid |= 1 << state.index
                b = state.pending[0]
                req |= st.pack_req(b.start, b.groups, b.tag) << (st.REQ_BITS * state.index)
            if state.rng.random() >= state.ready_busy:
                rsp_ready |= 1 << state.index
            if state.abort_next:
                abort |= 1 << state.index
        dut.rd_req_valid_i.value = req_valid
        dut.rd_req_i.value = req
        dut.rd_rsp_ready_i.value = rsp_ready
        dut.rd_abort_i.value = abort
        self._req_valid, self._rsp_ready, self._abort = req_valid, rsp_ready, abort

    def _sample(self) -> None:
        dut = self.dut
        self.running, self.wr_idx = st.decode_status(int(dut.status_o.value))
        self.check_wr_idx()
        req_ready = int(dut.rd_req_ready_o.value)
        rsp_valid = int(dut.rd_rsp_valid_o.value)
        rsp_all = int(dut.rd_rsp_o.value)
        bits = st.rsp_bits(self.comp_bits, self.lane)
        for state in self.ports:
            bit = 1 << state.index
            if not self.running:
                for burst in state.in_flight:
                    burst.not_running_seen = True
            if self._rsp_ready & rsp_valid & bit:
                value = (rsp_all >> (bits * state.index)) & ((1 << bits) - 1)
                state.rsp_cycles.append(self.cycle)
                self.check_rsp(state, st.ReadRsp.decode(value, self.comp_bits, self.lane))
            if self._abort & bit:
                state.abort_next = False
                if state.in_flight:
                    state.in_flight[0].aborted = True
            if self._req_valid & req_ready & bit:
                burst = state.pending.popleft()
                burst.w_lo = self.wr_idx
                burst.not_running_seen = not self.running
                state.in_flight.append(burst)

    async def run_phase(self):
        # Nothing is driven or checked before the first complete reset: the random initial
        # state may show a response valid.
        await FallingEdge(self.dut.rst_ni)
        await RisingEdge(self.dut.rst_ni)
        while True:
            await FallingEdge(self.dut.clk_o)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            self._sample()

    def check_phase(self):
        assert self.wr_checked > 0, "the write index was never checked against the writer"
        assert not self.errors, f"{len(self.errors)} sample-buffer errors, first: {self.errors[0]}"
