"""Environment of the acg_top harness: host, memory, probes, record scoreboards, test bases. One class per module."""
