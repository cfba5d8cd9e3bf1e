"""Register map of the specification, register bus access and its agent, shadow, test base. One class per module."""
