"""Environment of the front end in its harness: control, status, band events, test base. One class per module."""
