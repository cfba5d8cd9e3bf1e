"""AXI4-Lite register-bus agent of the acg_top harness (the s_axil_* ports): item, access
sequence, driver on cocotbext-axi's AxiLiteMaster and its channels, passive pin-level monitor,
and the agent with the register access methods the tests use."""
