"""Environment of the scheduler harness: host command agent and passive monitor."""

from pyuvm import uvm_env, uvm_sequencer

from env.sched.sched_host_driver import SchedHostDriver
from env.sched.sched_monitor import SchedMonitor


class SchedEnv(uvm_env):
    """Host command sequencer and driver, and the transfer monitor of acg_tb_sched."""

    def build_phase(self):
        self.seqr = uvm_sequencer("seqr", self)
        self.driver = SchedHostDriver("driver", self)
        self.monitor = SchedMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
