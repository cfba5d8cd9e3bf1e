"""The C driver of sw/ in the testbench: its shared library built by `make sw` and loaded
through ctypes (acg_lib), and the bridge that runs it against the simulated block
(acg_fw: the driver's bus accessors call back into the register agent and system memory)."""
