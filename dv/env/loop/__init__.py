"""Environment of the tracking-loop engine harness: channels, profiles, register port, scoreboard. One class per module."""
