"""Register-port agent of a unit harness's core-clock register port (one access at a time,
started by a toggle, answered when the harness's count of answers moves): item, access
sequence, driver, passive monitor."""
