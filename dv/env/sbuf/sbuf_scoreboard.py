"""Scoreboard of a band's write stream against the reference model.

The test gives, per band start, the words the model expects (acg_model FrontEnd.run(...).words
for the samples the band's port received from the start on). Every word the monitor reports is
compared in order; a word beyond the expected list, a missing sos, or a mismatch is an error.
Words of a band start whose expectation is not given yet (the test learns where the stream began
from the start tag, after the sos word) are kept and compared when it is given.
check_phase fails on any error and on fewer words than the test requires.
"""

from __future__ import annotations

import pyuvm


class SbufScoreboard(pyuvm.uvm_subscriber):
    """Subscriber of SbufWrMonitor. expect(words, min_words) opens a band start."""

    def build_phase(self):
        self.expected: list[int] = []
        self.min_words = 0
        self.received = 0
        self.matched = 0
        self.errors: list[str] = []
        self.starts_expected = 0
        self.starts_seen = 0
        self.waiting: list = []

    def expect(self, words, min_words: int | None = None) -> None:
        """The next band start's words; min_words (default all) must arrive by check_phase."""
        self.expected = [int(w) for w in words]
        self.min_words = len(self.expected) if min_words is None else min_words
        self.received = 0
        self.matched = 0
        self.starts_expected += 1
        waiting, self.waiting = self.waiting, []
        for item in waiting:
            self.compare(item)

    def error(self, text: str) -> None:
        if len(self.errors) < 20:
            self.logger.error(text)
        self.errors.append(text)

    def write(self, item):
        if item.sos:
            self.starts_seen += 1
            self.waiting = []
            if item.index != 0:
                self.error(f"band {item.band}: sos on word {item.index}")
        if self.starts_seen == self.starts_expected + 1:
            self.waiting.append(item)
            return
        if self.starts_seen != self.starts_expected:
            self.error(f"band {item.band}: word {item.index} from an unexpected band start "
                       f"({self.starts_seen} seen, {self.starts_expected} expected)")
            return
        self.compare(item)

    def compare(self, item):
        k = item.index
        self.received += 1
        if k >= len(self.expected):
            self.error(f"band {item.band}: word {k} beyond the {len(self.expected)} expected "
                       f"({item.word:#x} at {item.time_ps} ps)")
            return
        if item.word != self.expected[k]:
            self.error(f"band {item.band}: word {k} is {item.word:#x}, model {self.expected[k]:#x}"
                       f" (at {item.time_ps} ps)")
            return
        self.matched += 1

    def check_phase(self):
        if self.waiting:
            self.error(f"{len(self.waiting)} words of a band start the test never described")
        if self.received < self.min_words:
            self.error(f"only {self.received} words received, {self.min_words} required")
        assert not self.errors, f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}"
