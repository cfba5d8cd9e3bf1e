"""Register window of the acquisition unit (0x0C000), as doc/registers.rst ("Acquisition")
defines it. Typed from the specification page, not taken from the RTL."""

WINDOW = 0x0C000

CTRL = WINDOW + 0x000
STATUS = WINDOW + 0x004
BASE_LO = WINDOW + 0x008
BASE_HI = WINDOW + 0x00C
SIZE = WINDOW + 0x010
HEAD = WINDOW + 0x014
TAIL = WINDOW + 0x018
ERR_ADDR_LO = WINDOW + 0x01C
ERR_ADDR_HI = WINDOW + 0x020
ERR_RESP = WINDOW + 0x024
JOBS_DONE = WINDOW + 0x028
JOBS_REFUSED = WINDOW + 0x02C
CYC_JOB = WINDOW + 0x030
CYC_MAC = WINDOW + 0x034
LAST = WINDOW + 0x038
HO_LATENCY = WINDOW + 0x03C
CFG = WINDOW + 0x100

CTRL_ENABLE = 1 << 0

STATUS_RUNNING = 1 << 0
STATUS_READ_ERROR = 1 << 1      # W1C
STATUS_REFUSED = 1 << 2         # W1C
STATUS_IDLE = 1 << 3

ERR_RESP_VALID = 1 << 8

# Reset values of the table.
RESET_VALUES = {CTRL: 0, STATUS: 0x8, BASE_LO: 0, BASE_HI: 0, SIZE: 0, HEAD: 0, TAIL: 0,
                ERR_RESP: 0, JOBS_DONE: 0, JOBS_REFUSED: 0, CYC_JOB: 0, CYC_MAC: 0,
                LAST: 0xFFFF0000, HO_LATENCY: 0}

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


def ho_pool(word: int) -> int:
    """ACQ_HO_POOL[w]: bit k = channel 32 w + k."""
    return WINDOW + 0x040 + 4 * word


def template(t: int, k: int) -> int:
    """ACQ_TEMPLATE[t][k], t = 0..3, k = 0..4."""
    return WINDOW + 0x080 + 0x20 * t + 4 * k


def cfg_value(acq) -> int:
    """ACQ_CFG of a configuration (acg_model.acq.AcqCfg)."""
    return acq.S | ((acq.T.bit_length() - 1) << 8) | (acq.B << 16) | (acq.Gmax << 24)


def last_fields(value: int) -> dict:
    """ACQ_LAST: tag, status, handover channel."""
    return {"tag": value & 0xFF, "status": (value >> 8) & 0xFF, "ho_chan": value >> 16}
