"""Environment of the correlator lane and code generator harnesses: channel set-up, RAM driver, monitors, scoreboard. One class per module."""
