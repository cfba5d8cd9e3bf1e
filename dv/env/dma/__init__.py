"""Environment of the results DMA in its harness: drivers, monitors, memory, scoreboard, test base and cases. One class per module."""
