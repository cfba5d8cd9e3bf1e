"""Environment of the scheduler harness: command items and sequences, host driver, monitor, EDF checker. One class per module."""
