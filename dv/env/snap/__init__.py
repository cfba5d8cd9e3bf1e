"""Snapshot capture at the top level: the register window 0x0D000 and the snapshot ring host."""
