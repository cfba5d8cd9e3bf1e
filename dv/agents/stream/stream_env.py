"""Environment of a design with one stream input and one stream output."""

from pyuvm import UVMConfigItemNotFound, uvm_env, uvm_sequencer

from agents.stream.stream_monitor import StreamMonitor
from agents.stream.stream_sink_driver import StreamSinkDriver
from agents.stream.stream_source_driver import StreamSourceDriver
from scoreboards.in_order_scoreboard import InOrderScoreboard


class StreamEnv(uvm_env):
    """Source agent on the input, sink driver on the output, a monitor on each, a scoreboard.

    ConfigDB entries: "src_if" and "dst_if" (StreamIf), optional "tracker" (ResetTracker, whose
    assertions flush the scoreboard) and optional "reset_window" (CrossingResetWindow, which
    flushes it instead, at the end of the other side's window). The input monitor feeds the scoreboard's expected words,
    the output monitor its actual words and checks the output's valid/ready rule.
    """

    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = StreamSourceDriver("driver", self)
        self.sink = StreamSinkDriver("sink", self)
        self.src_mon = StreamMonitor("src_mon", self)
        self.src_mon.if_key = "src_if"
        self.dst_mon = StreamMonitor("dst_mon", self)
        self.dst_mon.if_key = "dst_if"
        self.dst_mon.check_hold = True
        self.scoreboard = InOrderScoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.src_mon.ap.connect(self.scoreboard.expected_export.analysis_export)
        self.dst_mon.ap.connect(self.scoreboard.actual_export.analysis_export)
        try:
            tracker = self.cdb_get("tracker")
        except UVMConfigItemNotFound:  # no reset under traffic in this test
            tracker = None
        try:
            window = self.cdb_get("reset_window")
        except UVMConfigItemNotFound:  # no one-sided reset of a crossing in this test
            window = None
        if window is not None:
            window.flush = self.scoreboard.flush
        elif tracker is not None:
            tracker.add_listener(self.scoreboard.flush)
