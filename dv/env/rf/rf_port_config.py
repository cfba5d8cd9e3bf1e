"""Configuration of one RF-port agent."""

import dataclasses


@dataclasses.dataclass
class RfPortConfig:
    """port: port index; port_bits: pins per component; code_bits: bits of the converter code
    (2 on a 4-bit port in the 2-bit format, the code then on the top pins)."""

    port: int
    port_bits: int
    code_bits: int
