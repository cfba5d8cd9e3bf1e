"""Scoreboard of the acquisition unit: every record of the map port (map records, then the
job-done record of each job) against the reference model's records for that job, bit for bit
under the model's masks, with the differing fields decoded; the handover commands against the
model's handover; the order of the jobs. Inputs are analysis FIFOs fed by the map monitor
(AcqRecord), the handover agent (AcqHoItem) and the memory agent (AcqRdItem).

A record is matched to its job by tag: the map records of a tag are collected until that tag's
job-done record, and the whole job is then compared with the oldest expectation of the tag."""

from __future__ import annotations

import collections

import cocotb
import pyuvm

from acg_model import acq_records as mrec

from env.acq.acq_ho_item import HO_CFG_ERROR, HO_DONE
from env.acq.acq_record import AcqRecord

ACQ_HANDED_OVER = 2
ACQ_HO_CFG_ERROR = 10


class AcqScoreboard(pyuvm.uvm_component):
    """ConfigDB: "acq_cfg" (acg_model.acq.AcqCfg). Call expect(AcqExpect) before the job's
    records arrive; forget(tag) drops an expectation (a job cut by a reset)."""

    def build_phase(self):
        self.acq = pyuvm.ConfigDB().get(self, "", "acq_cfg")
        self.map_fifo = pyuvm.uvm_tlm_analysis_fifo("map_fifo", self)
        self.ho_fifo = pyuvm.uvm_tlm_analysis_fifo("ho_fifo", self)
        self.rd_fifo = pyuvm.uvm_tlm_analysis_fifo("rd_fifo", self)
        self.expected: dict[int, collections.deque] = collections.defaultdict(collections.deque)
        self.collected: dict[int, list] = collections.defaultdict(list)
        self.errors: list[str] = []
        self.jobs_compared = 0
        self.records_compared = 0
        self.job_order: list[int] = []        # tags of the job-done records, in order
        self.job_records: dict[int, list] = collections.defaultdict(list)  # tag -> [JobDone]
        self.ho_items: list = []
        self.ho_used = 0                      # handover answers already matched to a job
        self.rd_items: list = []
        self.min_jobs = 1
        self.plant = None  # callable(tag, records) -> records: changes a copy (fires test)

    def connect_phase(self):
        self.map_get = self.map_fifo.get_export
        self.ho_get = self.ho_fifo.get_export
        self.rd_get = self.rd_fifo.get_export

    async def run_phase(self):
        cocotb.start_soon(self._drain(self.ho_get, self.ho_items.append))
        cocotb.start_soon(self._drain(self.rd_get, self.rd_items.append))
        while True:
            rec = await self.map_get.get()
            self._record(rec)

    @staticmethod
    async def _drain(port, sink):
        while True:
            sink(await port.get())

    # ---- Expectations ------------------------------------------------------------------------
    def expect(self, exp) -> None:
        self.expected[exp.tag].append(exp)

    def forget(self, tag: int) -> None:
        if self.expected[tag]:
            self.expected[tag].popleft()
        self.collected[tag] = []

    def pending(self) -> int:
        return sum(len(q) for q in self.expected.values())

    def fail(self, msg: str) -> None:
        self.errors.append(msg)
        self.logger.error(msg)

    # ---- Records -----------------------------------------------------------------------------
    def _record(self, rec: AcqRecord) -> None:
        if rec.is_map:
            self.collected[rec.tag].append(rec)
            if not self.expected[rec.tag] and not self._any_tag_pending():
                self.fail(f"{rec}: no job with tag {rec.tag} is expected")
            return
        if not rec.is_job:
            self.fail(f"record of unknown type {rec.rec_type:#04x} ({len(rec.beats)} beats) "
                      f"at cycle {rec.last_cycle}")
            return
        tag = rec.tag
        queue = self.expected[tag]
        if not queue:
            anys = [t for t, q in self.expected.items() if q and q[0].any_tag]
            if anys:
                queue = self.expected[anys[0]]
        if not queue:
            self.fail(f"{rec}: job-done record of tag {tag} that no job expects "
                      f"(status {(rec.beats[0] >> 16) & 0xFF})")
            return
        exp = queue.popleft()
        got = self.collected.pop(tag, []) + [rec]
        if exp.resolve is not None:
            try:
                exp = exp.resolve(got)
            except AssertionError as err:
                self.fail(f"tag {tag}: {err}")
                return
        self.job_order.append(tag)
        self.job_records[tag].append(mrec.decode_job_done(rec.beats))
        self._compare(exp, got)

    def _any_tag_pending(self) -> bool:
        return any(q and q[0].any_tag for q in self.expected.values())

    def _compare(self, exp, got: list) -> None:
        if exp.fields_only is not None:
            self._compare_fields(exp, got)
            return
        want = [list(r) for r in exp.records]
        if self.plant is not None:
            want = self.plant(exp.tag, want)
        name = f"tag {exp.tag}{' (' + exp.note + ')' if exp.note else ''}"
        self.jobs_compared += 1
        want_maps, got_maps = want[:-1], got[:-1]
        if len(got_maps) != len(want_maps):
            self.fail(f"{name}: {len(got_maps)} map records before the job-done record, the "
                      f"model gives {len(want_maps)}")
        for k, (w, g) in enumerate(zip(want_maps, got_maps)):
            self.records_compared += 1
            self._compare_map(name, k, w, g)
        self.records_compared += 1
        self._compare_job(name, want[-1], got[-1], exp.masks[-1] if exp.masks else None, exp)
        if got and got[-1].is_job:
            self._compare_handover(name, exp, got[-1])

    def _compare_fields(self, exp, got: list) -> None:
        name = f"tag {exp.tag}{' (' + exp.note + ')' if exp.note else ''}"
        self.jobs_compared += 1
        self.records_compared += len(got)
        if len(got) != 1:
            self.fail(f"{name}: {len(got) - 1} map records before the job-done record, none "
                      f"expected")
        job = mrec.decode_job_done(got[-1].beats)
        diffs = [f"{f} expected {v}, got {getattr(job, f)}" for f, v in exp.fields_only.items()
                 if getattr(job, f) != v]
        if diffs:
            self.fail(f"{name}: job-done record: {'; '.join(diffs)}")
        self._compare_handover(name, exp, got[-1])

    def _compare_map(self, name: str, k: int, want: list, got: AcqRecord) -> None:
        if got.beats == want:
            return
        wh = mrec.decode_map_header(want[0])
        gh = mrec.decode_map_header(got.beats[0])
        where = f"{name}: map record {k} (index {wh['index']}, interval {wh['interval']:#x})"
        diffs = [f"{f} expected {wh[f]:#x}, got {gh[f]:#x}" for f in wh if wh[f] != gh[f]]
        if diffs:
            self.fail(f"{where}: header field {'; '.join(diffs)}")
        if len(got.beats) != len(want):
            self.fail(f"{where}: {len(got.beats)} beats, the model gives {len(want)}")
            return
        _, wv = mrec.map_record_values(want, self.acq)
        _, gv = mrec.map_record_values(got.beats, self.acq)
        bad = [v for v in range(len(wv)) if not (wv[v] == gv[v]).all()]
        if bad:
            v = bad[0]
            self.fail(f"{where}: {len(bad)} of {len(wv)} values differ; first value {v} "
                      f"({self._value_place(wh, v)}): expected {wv[v].tolist()}, got "
                      f"{gv[v].tolist()}")

    def _value_place(self, head: dict, v: int) -> str:
        a = self.acq
        per = a.S * a.B
        d = head["index"] * (a.T // a.B) + v // per
        e = v % per
        s, b = e // a.B, e % a.B
        c = a.S >> head["groups"]
        g, pos = s // c, s % c
        h = pos * a.T + (a.T - 1 - d)
        return f"address d {d}, section {s}, bin {b}: code {g}, hypothesis {h}"

    def _compare_job(self, name: str, want: list, got: AcqRecord, mask, exp) -> None:
        mask = mask or [(1 << 128) - 1] * len(want)
        w = mrec.decode_job_done(want)
        g = mrec.decode_job_done(got.beats)
        bad_beats = [k for k in range(len(want)) if (want[k] ^ got.beats[k]) & mask[k]]
        if bad_beats:
            fields = []
            for f in ("tag", "status", "ho_chan", "detected", "confirmed", "handed_over", "n0",
                      "floor", "mac_cycles", "conf_floor", "ho_start"):
                if f == "mac_cycles" and not (mask[1] >> 32) & 1:
                    continue
                if getattr(w, f) != getattr(g, f):
                    fields.append(f"{f} expected {getattr(w, f)}, got {getattr(g, f)}")
            if len(w.peaks) != len(g.peaks):
                fields.append(f"valid peaks expected {len(w.peaks)}, got {len(g.peaks)}")
            for k, (pw, pg) in enumerate(zip(w.peaks, g.peaks)):
                if pw != pg:
                    fields.append(f"peak {k} expected (g {pw.g}, h {pw.h}, b {pw.b}, N {pw.amp}), "
                                  f"got (g {pg.g}, h {pg.h}, b {pg.b}, N {pg.amp})")
            if w.conf_peak != g.conf_peak:
                fields.append(f"confirmation peak expected {w.conf_peak}, got {g.conf_peak}")
            if not fields:
                fields.append(f"beats {bad_beats} differ in reserved or unlisted bits: "
                              + ", ".join(f"{k}: expected {want[k]:#034x}, got "
                                          f"{got.beats[k]:#034x}" for k in bad_beats))
            self.fail(f"{name}: job-done record: {'; '.join(fields)}")
        if g.job_cycles < g.mac_cycles:
            self.fail(f"{name}: job-done record: job cycles {g.job_cycles} below the correlator "
                      f"running cycles {g.mac_cycles}")

    def _compare_handover(self, name: str, exp, rec: AcqRecord) -> None:
        # The stand-ins' events up to this job-done record belong to this job (one handover
        # job at a time: the unit sends its record after the handover ends).
        events = []
        while self.ho_used < len(self.ho_items) and \
                self.ho_items[self.ho_used].cycle <= rec.last_cycle:
            events.append(self.ho_items[self.ho_used])
            self.ho_used += 1
        answers = [it for it in events if it.kind == "A"]
        tried = [it.chan for it in answers]
        if exp.handover is None and exp.candidates is None:
            if answers and exp.status not in (ACQ_HANDED_OVER, ACQ_HO_CFG_ERROR):
                self.fail(f"{name}: handover commands to channels {tried} for a job that, by "
                          f"the model, offers none (status {exp.status})")
            return
        if exp.candidates is not None and tried != exp.candidates:
            self.fail(f"{name}: handover commands went to channels {tried}, the unit must try "
                      f"{exp.candidates} (lowest candidate first, refused ones skipped)")
        for it in answers:
            if it.cmd["op"] != 5:
                self.fail(f"{name}: {it}: operation {it.cmd['op']}, not ChanCmdHandover (5)")
        taken = [it for it in answers if it.result in (HO_DONE, HO_CFG_ERROR)]
        if exp.handover is None:
            if taken and exp.status not in (ACQ_HANDED_OVER, ACQ_HO_CFG_ERROR):
                self.fail(f"{name}: a handover command was taken, the model gives none")
            return
        if not taken:
            self.fail(f"{name}: no handover command taken, the model hands over to channel "
                      f"{exp.handover.chan}")
            return
        cmd = taken[-1].cmd
        ho = exp.handover
        diffs = []
        if cmd["chan"] != ho.chan:
            diffs.append(f"chan expected {ho.chan}, got {cmd['chan']}")
        for part, want in (("cfg", ho.cfg), ("start", ho.start), ("shadow", ho.shadow)):
            for field, value in want.items():
                gv = cmd[part].get(field)
                if gv is not None and int(gv) != int(value) and \
                        (int(gv) - int(value)) % (1 << 32) != 0:
                    diffs.append(f"{part}.{field} expected {int(value):#x}, got {int(gv):#x}")
        if diffs:
            self.fail(f"{name}: handover command: {'; '.join(diffs)}")

    # ---- End of test ------------------------------------------------------------------------
    def check_phase(self):
        left = {t: len(q) for t, q in self.expected.items() if q}
        if left:
            self.fail(f"jobs expected but never completed (tag: count): {left}")
        stray = {t: len(r) for t, r in self.collected.items() if r}
        if stray:
            self.fail(f"map records without their job-done record (tag: count): {stray}")
        if self.jobs_compared < self.min_jobs:
            self.fail(f"only {self.jobs_compared} jobs compared, at least {self.min_jobs} "
                      f"required")
        assert not self.errors, f"acquisition scoreboard: {len(self.errors)} errors, first: " \
            f"{self.errors[0]}"
