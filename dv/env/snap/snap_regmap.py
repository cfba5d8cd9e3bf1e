"""Register window of the snapshot unit (registers page, "Snapshot capture (0x0D000)"), typed
from the specification, not taken from the RTL."""

WINDOW = 0x0D000
SNAP_CMD = WINDOW + 0x000
SNAP_STATUS = WINDOW + 0x004
SNAP_CFG = WINDOW + 0x008
SNAP_LEN = WINDOW + 0x00C
SNAP_START_LO = WINDOW + 0x010
SNAP_START_HI = WINDOW + 0x014
SNAP_OFFSET = WINDOW + 0x018
SNAP_FIRST_LO = WINDOW + 0x020
SNAP_FIRST_HI = WINDOW + 0x024
SNAP_DELIVERED = WINDOW + 0x028
SNAP_INFO = WINDOW + 0x02C

CMD_ARM = 1 << 0
CMD_ABORT = 1 << 1
CFG_MODE_STROBE = 1 << 4

# IRQ_STATUS bit of the unit's error event (snapshot unit page, "Statuses").
IRQ_SNAP_ERROR = 1 << 6


def cfg_value(band: int, strobe: bool) -> int:
    return (band & 1) | int(strobe) * CFG_MODE_STROBE


def info_value(comp_bits: int) -> int:
    """SNAP_INFO: 2,032 samples per full record, 8 per data beat, the stored bits."""
    return 2032 | 8 << 16 | (comp_bits & 0xF) << 24
