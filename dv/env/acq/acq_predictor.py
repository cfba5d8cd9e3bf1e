"""Expected results of a job from the reference model (acg_model.acq.run_job), given the band
samples the players wrote, the memory the codes are read from, the handover templates and
channels, turned into the scoreboard's AcqExpect."""

from __future__ import annotations

from acg_model import acq as macq
from acg_model import acq_records as mrec

from env.acq.acq_expect import AcqExpect
from env.acq.acq_mem_view import AcqMemView


class AcqPredictor:
    def __init__(self, acq_cfg, player, mem):
        self.acq = acq_cfg
        self.player = player
        self.mem = AcqMemView(mem)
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
        mask = list(result.mask)
        if mac_known is False:
            mask = mrec.job_mask(False)
        masks = [None] * (len(records) - 1) + [mask]
        tried = list(result.ho_tried) if result.ho_tried else None
        refused = set(channels.refuse) & set(tried or []) if channels is not None else set()
        return AcqExpect(tag=int(desc.tag), records=records, masks=masks,
                         status=int(result.status), handover=result.handover,
                         candidates=tried, refused=refused, note=note)
