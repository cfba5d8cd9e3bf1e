"""Shared helpers of the environments: packed-struct views, signal access, cycle watchdog, reset edges, configuration. One class per module."""
