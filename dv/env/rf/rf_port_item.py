"""Sequence item of the RF-port agent: a block of raw port codes played back to back."""

import numpy as np
import pyuvm


class RfSamples(pyuvm.uvm_sequence_item):
    """i_codes, q_codes: raw port codes (uint8 arrays of equal length); valid: optional boolean
    array of the same length, False entries are cycles without a sample (their codes are not
    played). wait_done: the driver returns the item only when playback has ended."""

    def __init__(self, name, i_codes, q_codes, valid=None, wait_done=True):
        super().__init__(name)
        self.i_codes = np.asarray(i_codes, dtype=np.uint8)
        self.q_codes = np.asarray(q_codes, dtype=np.uint8)
        if self.i_codes.shape != self.q_codes.shape:
            raise ValueError("I and Q code arrays differ in length")
        self.valid = None if valid is None else np.asarray(valid, dtype=bool)
        if self.valid is not None and self.valid.shape != self.i_codes.shape:
            raise ValueError("valid mask and codes differ in length")
        self.wait_done = wait_done

    def valid_codes(self):
        """(i, q) of the cycles that carry a sample, in order."""
        if self.valid is None:
            return self.i_codes, self.q_codes
        return self.i_codes[self.valid], self.q_codes[self.valid]

    def __str__(self):
        n = len(self.i_codes) if self.valid is None else int(self.valid.sum())
        return f"{self.get_name()}: {n} samples in {len(self.i_codes)} cycles"
