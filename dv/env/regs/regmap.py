"""Register map of the AXI4-Lite window, as doc/registers.rst defines it.

Offsets are byte addresses in the 1 MiB window; per-instance registers are functions of the
instance index. Field helpers pack and unpack the documented fields. The values are typed from
the specification page, not taken from the RTL.
"""

# ---- Identification and interrupts -------------------------------------------------------------
ID = 0x00000
VERSION = 0x00004
CFG0 = 0x00008
CFG1 = 0x0000C
CFG2 = 0x00010
IRQ_STATUS = 0x00040
IRQ_ENABLE = 0x00044
IRQ_RAW = 0x00048

ID_VALUE = 0x41434730          # "ACG0"
VERSION_VALUE = 0x00010000

# IRQ_STATUS bits
IRQ_FE_ERROR = 1 << 0
IRQ_CHAN_OVERRUN = 1 << 1
IRQ_CHAN_CFG_ERROR = 1 << 2
IRQ_DMA_ERROR = 1 << 3
IRQ_BAND_REFUSED = 1 << 4
IRQ_ACQ_ERROR = 1 << 5
IRQ_SNAP_ERROR = 1 << 6
IRQ_RING_EPOCH = 1 << 8
IRQ_RING_CORR_MAP = 1 << 9
IRQ_RING_SNAPSHOT = 1 << 10
IRQ_JOB_DONE = 1 << 16
IRQ_LOCK = 1 << 24
IRQ_ERROR_MASK = 0xFF
IRQ_RING_MASK = 0xFF00

# ---- Front-end ports ---------------------------------------------------------------------------
FE_BASE = 0x01000
FE_STRIDE = 0x100
FE_CFG = 0x00
FE_STATUS = 0x04
BLANK_COUNT = 0x08
DROP_COUNT = 0x0C
TIME_CAPTURE_LO = 0x10
TIME_CAPTURE_HI = 0x14
START_TAG_LO = 0x18
START_TAG_HI = 0x1C
HIST_SEQ = 0x20
HIST_I = 0x40
HIST_Q = 0x80

FE_CFG_RESET = 0x00000080

# FE_STATUS bits
FE_ST_RUNNING = 1 << 0
FE_ST_FIFO_OVERFLOW = 1 << 1
FE_ST_CAPTURED = 1 << 2
FE_ST_CAPTURE_LOST = 1 << 3
FE_ST_HIST_HOLD = 1 << 4


def fe_reg(port: int, offset: int) -> int:
    """Address of a front-end register of port p."""
    return FE_BASE + FE_STRIDE * port + offset


def hist_i(port: int, k: int) -> int:
    return fe_reg(port, HIST_I + 4 * k)


def hist_q(port: int, k: int) -> int:
    return fe_reg(port, HIST_Q + 4 * k)


def fe_cfg(fmt: int = 0, decim: int = 0, shift: int = 8, blank_thr: int = 0,
           blank_win: int = 0, hist_win: int = 0) -> int:
    """FE_CFG value: [0] format, [3:1] decimation code, [7:4] shift, [11:8] blanking
    threshold, [19:12] blanking window, [23:20] histogram window n."""
    for name, value, width in (("fmt", fmt, 1), ("decim", decim, 3), ("shift", shift, 4),
                               ("blank_thr", blank_thr, 4), ("blank_win", blank_win, 8),
                               ("hist_win", hist_win, 4)):
        if not 0 <= value < (1 << width):
            raise ValueError(f"FE_CFG.{name} = {value} does not fit {width} bits")
    return (fmt | (decim << 1) | (shift << 4) | (blank_thr << 8) | (blank_win << 12)
            | (hist_win << 20))


# ---- Bands -------------------------------------------------------------------------------------
BAND_BASE = 0x02000
BAND_STRIDE = 0x40
BAND_CTRL = 0x00
BAND_STATUS = 0x04
WR_IDX_LO = 0x08
WR_IDX_HI = 0x0C

BAND_ST_RUNNING = 1 << 0
BAND_ST_REFUSED = 1 << 1
BAND_ST_OVERFLOW_STOP = 1 << 2


def band_reg(band: int, offset: int) -> int:
    """Address of a band register of band b."""
    return BAND_BASE + BAND_STRIDE * band + offset


def band_ctrl(enable: bool, port: int) -> int:
    """BAND_CTRL value: [0] enable, [5:4] source port."""
    if not 0 <= port < 4:
        raise ValueError("BAND_CTRL.port is two bits")
    return int(bool(enable)) | (port << 4)


# ---- Channel commands --------------------------------------------------------------------------
CHAN_CMD = 0x03000
CHAN_CMD_STATUS = 0x03004
STG_CFG = 0x03010
STG_START = 0x03040
STG_SHADOW = 0x03060
READBACK = 0x03080
CHAN_STATE = 0x03100

CHAN_OP_START = 1
CHAN_OP_STOP = 2
CHAN_OP_SHADOW = 3
CHAN_OP_READ = 4

CMD_ST_BUSY = 1 << 0
CMD_ST_REFUSED = 1 << 1
CMD_ST_DONE = 1 << 2


def chan_cmd(chan: int, op: int) -> int:
    """CHAN_CMD value: [7:0] channel, [11:8] operation."""
    return (chan & 0xFF) | ((op & 0xF) << 8)


def stg_cfg(k: int) -> int:
    return STG_CFG + 4 * k


def stg_start(k: int) -> int:
    return STG_START + 4 * k


def stg_shadow(k: int) -> int:
    return STG_SHADOW + 4 * k


def readback(k: int) -> int:
    return READBACK + 4 * k


def chan_state(word: int) -> int:
    return CHAN_STATE + 4 * word


# ---- Finger profiles ---------------------------------------------------------------------------
PROFILE_BASE = 0x04000


def profile_lo(profile: int, finger: int) -> int:
    return PROFILE_BASE + 0x40 * profile + 8 * finger


def profile_hi(profile: int, finger: int) -> int:
    return PROFILE_BASE + 0x40 * profile + 8 * finger + 4


# ---- Memory codes ------------------------------------------------------------------------------
MCODE_ADDR = 0x05000
MCODE_DATA = 0x05004

# ---- Scheduler and performance -----------------------------------------------------------------
PERF_CTRL = 0x06000
PERF_CYCLES = 0x06004


def lane_busy(lane: int) -> int:
    return 0x06010 + 4 * lane


def lane_slots(lane: int) -> int:
    return 0x06020 + 4 * lane


def lane_load(lane: int) -> int:
    """LANE_LOAD[l]: busy cycles of lane l in the last completed window of LANE_LOAD_WINDOW."""
    return 0x06030 + 4 * lane


LANE_LOAD_WINDOW = 65536


# ---- Configuration registers -------------------------------------------------------------------
def decode_cfg(cfg0: int, cfg1: int, cfg2: int) -> dict:
    """The configuration fields that CFG0..CFG2 report."""
    return {
        "num_ports": cfg0 & 0xFF,
        "num_bands": (cfg0 >> 8) & 0xFF,
        "num_lanes": (cfg0 >> 16) & 0xFF,
        "num_fingers": (cfg0 >> 24) & 0xFF,
        "num_channels": cfg1 & 0xFFFF,
        "lane_samples": (cfg1 >> 16) & 0xFF,
        "sbuf_comp_bits": (cfg1 >> 24) & 0xFF,
        "sbuf_words": 1 << (cfg2 & 0xFF),
        "mcode_slots": (cfg2 >> 8) & 0xFF,
        "num_profiles": (cfg2 >> 16) & 0xFF,
        "port_sample_bits": (cfg2 >> 24) & 0xFF,
    }


# ---- Results DMA rings (interfaces page, "Results DMA"; formats page, "Rings and ring indices"
# and the record layouts) --------------------------------------------------------------------
# Slot sizes of the correlation-map and snapshot rings are the DMA unit page's choice (results
# DMA microarchitecture, "Slot sizes"): the epoch record's 4 + num_fingers / 2 beats, a map slot
# of one header beat plus one complex 32-bit value per tap of every section, a snapshot slot of
# one 4 KiB page.
RING_EPOCH = 0
RING_MAP = 1
RING_SNAP = 2
NUM_RINGS = 3
RING_NAMES = ("epoch", "map", "snapshot")
READ_ID = 3  # AXI ID of the read client (descriptor fetch)

RING_WINDOW = 0x08000
RING_STRIDE = 0x40

BASE_LO = 0x00
BASE_HI = 0x04
CTRL = 0x08
TIMEOUT = 0x0C
WR = 0x10
RD = 0x14
STATUS = 0x18
ERR_ADDR_LO = 0x1C
ERR_ADDR_HI = 0x20
ERR_RESP = 0x24
DROPPED = 0x28
RING_REGS = {"BASE_LO": BASE_LO, "BASE_HI": BASE_HI, "CTRL": CTRL, "TIMEOUT": TIMEOUT,
             "WR": WR, "RD": RD, "STATUS": STATUS, "ERR_ADDR_LO": ERR_ADDR_LO,
             "ERR_ADDR_HI": ERR_ADDR_HI, "ERR_RESP": ERR_RESP, "DROPPED": DROPPED}
# Registers with a reset value of 0 that read back what was written (RW).
RW_REGS = ("BASE_LO", "BASE_HI", "CTRL", "TIMEOUT", "RD")
RO_REGS = ("WR", "ERR_ADDR_LO", "ERR_ADDR_HI", "ERR_RESP", "DROPPED")

CTRL_ENABLE = 1 << 0
CTRL_SIZE_LSB = 8
CTRL_SIZE_MASK = 0x1F
CTRL_COUNT_LSB = 16
SIZE_CODE_MIN = 1
SIZE_CODE_MAX = 16

STATUS_RUNNING = 1 << 0
STATUS_ERR_STOP = 1 << 1
STATUS_REFUSED = 1 << 2
STATUS_FULL = 1 << 3

ERR_RESP_VALID = 1 << 8

# Read-channel error log (registers page, "Read-channel error log").
RD_ERR_ADDR_LO = 0x08100
RD_ERR_ADDR_HI = 0x08104
RD_ERR_RESP = 0x08108
RD_ERR_COUNT = 0x0810C

BASE_ALIGN = 4096
ADDR_BITS = 40
BEAT_BYTES = 16
BURST_BEATS_MAX = 16
PAGE_BYTES = 4096

# AXI4 manager attributes (integration page, "AXI4 manager attributes").
AW_SIZE = 4
AW_BURST_INCR = 1
AW_CACHE = 0b0011
AW_PROT = 0b010  # unprivileged, Non-secure, data (AWPROT = ARPROT)
AW_LOCK = 0
AW_QOS = 0
AR_CACHE = 0b0011  # results DMA unit page, "Read path"
AR_PROT = 0b010

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# Group-correlator geometry of the two shipped configurations (sections x taps), for the map
# slot size; the reference model's configuration dicts do not carry it.
GC_GEOMETRY = {8: (16, 128), 4: (2, 64)}  # keyed by num_fingers: handset 8, wearable 4


def reg(ring: int, offset: int) -> int:
    """Byte address of a ring register."""
    return RING_WINDOW + RING_STRIDE * ring + offset


def ctrl_value(size_code: int, count: int = 0, enable: bool = True) -> int:
    return (int(enable) * CTRL_ENABLE | (size_code & CTRL_SIZE_MASK) << CTRL_SIZE_LSB
            | (count & 0xFFFF) << CTRL_COUNT_LSB)


def epoch_slot_beats(num_fingers: int) -> int:
    return 4 + num_fingers // 2


def slot_beats(ring: int, cfg: dict) -> int:
    if ring == RING_EPOCH:
        return epoch_slot_beats(cfg["num_fingers"])
    if ring == RING_MAP:
        sections, taps = GC_GEOMETRY[cfg["num_fingers"]]
        return 1 + sections * taps // 4
    return PAGE_BYTES // BEAT_BYTES
