"""RF sample-port agent (configuration, item, sequence, driver, player control) and the composite-signal stimulus. One class per module."""
