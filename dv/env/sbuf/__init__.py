"""Environment of the sample-buffer harness: write driver, read bursts, scoreboard, test base. One class per module."""
