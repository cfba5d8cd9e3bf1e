"""What the scoreboard expects of one job: its records (map records, then the job-done record)
as lists of 128-bit beats with a mask per beat (bits the model predicts), the handover
command, and the channels offered to the handover (for the order of the commands)."""

from __future__ import annotations

import dataclasses


@dataclasses.dataclass
class AcqExpect:
    tag: int
    records: list                 # [[beat, ...], ...]
    masks: list                   # [[mask, ...], ...] the same shape; None: all bits
    status: int
    handover: object = None       # acg_model.acq.Handover of the command that must be taken
    candidates: list | None = None  # channels in the order the unit must try them
    refused: set = dataclasses.field(default_factory=set)  # of them, refused by the stand-in
    note: str = ""
    any_tag: bool = False         # the record's tag is not known in advance (ReadError)
    # Where the model cannot give the record (a read error): only these job-done fields are
    # checked (JobDone attribute -> value) and no map record may come.
    fields_only: dict | None = None
    # A job whose records depend on a value known only from its records (the n0 of a job
    # started behind a running writer): called with the job's records when its job-done
    # record arrives, returns the AcqExpect to compare with (and may fail the test itself).
    resolve: object = None
