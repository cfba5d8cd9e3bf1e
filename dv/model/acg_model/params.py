"""Constants of the Acadia-GNSS numeric contract, as the reference model uses them.

The values mirror the shared package of the RTL (acg_pkg) and the specification pages
(architecture, formats). They are typed here, not parsed from the RTL, so that the model stays
an independent reading of the specification.
"""

from __future__ import annotations

# ---- Configurations ----------------------------------------------------------------------------
# Fields of acg_cfg_t that the model needs.
CFG_HANDSET = {
    "num_ports": 4,
    "port_sample_bits": 4,
    "num_bands": 2,
    "sbuf_words": 8192,
    "sbuf_comp_bits": 5,
    "num_channels": 128,
    "num_fingers": 8,
    "num_lanes": 2,
    "lane_samples": 8,
    "preint_samples": 16,
    "num_profiles": 8,
    "mcode_slots": 16,
}

CFG_WEARABLE = {
    "num_ports": 1,
    "port_sample_bits": 2,
    "num_bands": 1,
    "sbuf_words": 2048,
    "sbuf_comp_bits": 3,
    "num_channels": 8,
    "num_fingers": 4,
    "num_lanes": 1,
    "lane_samples": 4,
    "preint_samples": 16,
    "num_profiles": 4,
    "mcode_slots": 4,
}

CONFIGS = {"handset": CFG_HANDSET, "wearable": CFG_WEARABLE}

# ---- Sample path -------------------------------------------------------------------------------
RF_FMT_2BIT = 0
RF_FMT_4BIT = 1

# decim_e code -> decimation factor D
DECIM_FACTORS = {0: 1, 1: 2, 2: 4, 3: 5, 4: 10, 5: 20, 6: 40}
FIR_TAPS_PER_PHASE = 4
FIR_COEF_WIDTH = 10
FIR_COEF_SUM = 256
FIR_SHIFT_MAX = 15
UNITY_SHIFT = 8

SBUF_WORD_SAMPLES = 8
SBUF_GUARD_SAMPLES = 256
SAMPLE_IDX_WIDTH = 48
PORT_COUNT_WIDTH = 48
BLANK_COUNT_WIDTH = 32
HIST_WINDOW_MAX = 12
HIST_BINS = 16

# sbuf_status_e
SBUF_OK = 0
SBUF_NOT_WRITTEN = 1
SBUF_OVERRUN = 2
SBUF_DISABLED = 3

SLOT_GROUPS_MAX = 4096
SLOT_GROUPS_MIN = 16

# ---- Code generator and NCOs -------------------------------------------------------------------
CODE_CHIP_WIDTH = 14
CODE_FRAC_WIDTH = 32
CODE_RATE_WIDTH = 32
CODE_RATE_MAX = 0xA000_0000  # 0.625 chip per sample
CODE_LEN_MIN = 2
LFSR_MIN_STAGES = 2
LFSR_MAX_STAGES = 14
SEC_CODE_MAX_LEN = 128
SEC_IDX_WIDTH = 7
MCODE_SLOT_CHIPS = 4096
MCODE_WORD_CHIPS = 32
DELAY_TAPS = 16
TAP_SPACING_MAX = 4
FINGER_MAX_NONZERO = 4
DELAY_HISTORY = (DELAY_TAPS - 1) * TAP_SPACING_MAX  # 60 replica bits kept in the context
EPOCH_PERIODS_MAX = 255
EPOCH_IDX_WIDTH = 32

CARR_PHASE_WIDTH = 32
CARR_RATE_WIDTH = 32
CARR_CYCLE_WIDTH = 32
CARR_TABLE_IDX_WIDTH = 6
CARR_TABLE_SIZE = 1 << CARR_TABLE_IDX_WIDTH
CARR_AMP = 63
ACC_WIDTH = 32
ACC_MAX = (1 << (ACC_WIDTH - 1)) - 1  # saturation is symmetric: +-(2^31 - 1)

# finger_weight_e: 3-bit code -> weight
WEIGHT_CODES = {0b000: 0, 0b001: 1, 0b010: 2, 0b110: -2, 0b111: -1}
WEIGHT_ENCODE = {w: c for c, w in WEIGHT_CODES.items()}
WEIGHT_WIDTH = 3

CODE_SRC_LFSR = 0
CODE_SRC_MEMORY = 1

# chan_state_e
CHAN_IDLE = 0
CHAN_STARTING = 1
CHAN_RUNNING = 2
CHAN_OVERRUN = 3
CHAN_CFG_ERROR = 4

# epoch_flags_t bit positions (the packed struct lists reserved[7:0] first, so it is on top)
FLAG_SHADOW_LOOP = 1 << 2
FLAG_SHADOW_HOST = 1 << 3
FLAG_OVERRUN = 1 << 4
FLAG_ACC_OVERFLOW = 1 << 5
FLAG_PARTIAL = 1 << 6
FLAG_LATE_UPDATE = 1 << 7
FLAG_NAMES = {
    "shadow_loop": FLAG_SHADOW_LOOP,
    "shadow_host": FLAG_SHADOW_HOST,
    "overrun": FLAG_OVERRUN,
    "acc_overflow": FLAG_ACC_OVERFLOW,
    "partial": FLAG_PARTIAL,
    "late_update": FLAG_LATE_UPDATE,
}

# ---- Records -----------------------------------------------------------------------------------
BEAT_BYTES = 16
REC_EPOCH = 0x01
REC_CORR_MAP = 0x02
REC_SNAPSHOT = 0x03
REC_JOB_DONE = 0x04


def decim_factor(code: int) -> int:
    """Decimation factor D of a decim_e code; ValueError for a code the front end refuses."""
    if code not in DECIM_FACTORS:
        raise ValueError(f"decimation code {code} is not a decim_e value")
    return DECIM_FACTORS[code]


def decode_flags(flags: int) -> dict:
    """epoch_flags_t as a dict of booleans."""
    return {name: bool(flags & bit) for name, bit in FLAG_NAMES.items()}


def encode_flags(**names: bool) -> int:
    """epoch_flags_t from keyword booleans, e.g. encode_flags(partial=True)."""
    value = 0
    for name, on in names.items():
        if name not in FLAG_NAMES:
            raise KeyError(f"unknown epoch flag {name}")
        if on:
            value |= FLAG_NAMES[name]
    return value


def to_signed(value: int, width: int) -> int:
    """Two's-complement reading of the low `width` bits of value."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_unsigned(value: int, width: int) -> int:
    """Bit pattern of value in `width` bits."""
    return value & ((1 << width) - 1)
