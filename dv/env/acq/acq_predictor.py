"""Expected results of a job from the reference model (acg_model.acq.run_job), given the band
samples the players wrote, the memory the codes are read from, the handover templates and
channels, turned into the scoreboard's AcqExpect."""

from __future__ import annotations

from acg_model import acq as macq
from acg_model import acq_records as mrec

from env.acq.acq_expect import AcqExpect


class AcqPredictor:
    def __init__(self, acq_cfg, player, mem):
        self.acq = acq_cfg
        self.player = player
        self.mem = mem
        self.templates = None   # [HoTemplate] * 4 as written to ACQ_TEMPLATE; None: reset
        self.channels = None    # HandoverChannels

    def run(self, desc, *, wr_idx=None, abort=None, channels=None):
        return macq.run_job(self.player.band_samples(), desc, self.acq, wr_idx=wr_idx,
                            templates=self.templates, mem=self.mem,
                            channels=channels if channels is not None else self.channels,
                            abort=abort)

    def expect(self, desc, *, wr_idx=None, abort=None, channels=None, note: str = "",
               mac_known: bool | None = None) -> AcqExpect:
        result = self.run(desc, wr_idx=wr_idx, abort=abort, channels=channels)
        return self.from_result(result, desc, note=note, mac_known=mac_known,
                                channels=channels if channels is not None else self.channels)

    def from_result(self, result, desc, *, note: str = "", mac_known: bool | None = None,
                    channels=None) -> AcqExpect:
        records = [list(rec) for rec in result.records]
        if mac_known is None:
            mac_known = result.job_done.mac_cycles is not None and not _aborted(result)
        masks = [None] * (len(records) - 1) + [mrec.job_mask(mac_known)]
        candidates, refused = None, set()
        if channels is not None and int(desc.handover) and result.confirmed:
            candidates, refused = self.candidates(channels, result)
        return AcqExpect(tag=int(desc.tag), records=records, masks=masks,
                         status=int(result.status), handover=result.handover,
                         candidates=candidates, refused=refused, note=note)

    def candidates(self, channels, result):
        """The channels the unit offers the handover to, lowest first, up to the one taken
        (acquisition unit page, "Channel allocation"), and those of them refused."""
        pool = channels.pool
        if not isinstance(pool, int):
            pool = sum(1 << c for c in pool)
        ok_states = (0, 3, 4)  # ChanIdle, ChanOverrun, ChanCfgError
        order = [c for c in range(self.acq.num_channels)
                 if (pool >> c) & 1 and channels.states.get(c, 0) in ok_states]
        tried = []
        for c in order:
            tried.append(c)
            if c not in channels.refuse:
                break
        return tried, set(channels.refuse) & set(tried)


def _aborted(result) -> bool:
    dwells = [d for d in (result.detection, result.confirmation) if d is not None]
    return any(int(d.status) != 0 for d in dwells)
