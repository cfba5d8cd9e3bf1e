"""Power control at the top level: the register window 0x07000 and the quiesce scenarios."""
