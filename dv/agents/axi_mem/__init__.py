"""AXI4 subordinate (memory) agent: configuration, the cooperative memory on cocotbext-axi's
AxiRam and the adversarial subordinate built on cocotbext-axi's channel models, its driver,
passive monitor and control sequences."""
