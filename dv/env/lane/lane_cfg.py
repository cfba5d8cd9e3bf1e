"""Configuration values and fixed constants of the correlation path, as rtl/pkg/acg_pkg.sv has them.

The correlation-path harnesses report which configuration they were built with through their
``cfg_wearable_o`` output; ``config_of(dut)`` turns that into one of the dictionaries below.
"""

HANDSET = {
    "name": "handset",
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

WEARABLE = {
    "name": "wearable",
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

# Fixed constants of the package.
SAMPLE_IDX_WIDTH = 48
SBUF_WORD_SAMPLES = 8
SBUF_GUARD_SAMPLES = 256
SLOT_GROUPS_MAX = 4096
SLOT_GROUPS_WIDTH = 13
SLOT_GROUPS_MIN = 16
CODE_RATE_MAX = 0xA000_0000
LFSR_MAX_STAGES = 14
SEC_CODE_MAX_LEN = 128
MCODE_SLOT_CHIPS = 4096
DELAY_TAPS = 16
ACC_MAX = (1 << 31) - 1
CORE_PERIOD_PS = 2444

# chan_state_e
CHAN_IDLE = 0
CHAN_STARTING = 1
CHAN_RUNNING = 2
CHAN_OVERRUN = 3
CHAN_CFG_ERROR = 4
CHAN_QUIESCED = 5

# chan_cmd_op_e and chan_ram_op_e
CMD_START = 1
CMD_STOP = 2
CMD_SHADOW = 3
CMD_READ = 4
RAM_START = 0
RAM_SHADOW = 1
RAM_READ = 2

# sbuf_status_e
SBUF_OK = 0
SBUF_NOT_WRITTEN = 1
SBUF_OVERRUN = 2
SBUF_DISABLED = 3

# finger_weight_e: weight value -> 3-bit code
WEIGHT_CODE = {0: 0b000, 1: 0b001, 2: 0b010, -2: 0b110, -1: 0b111}


def config_of(dut) -> dict:
    """The configuration a correlation-path harness was built with."""
    return dict(WEARABLE if int(dut.cfg_wearable_o.value) else HANDSET)


def buffer_window(cfg: dict) -> int:
    """Samples behind the write index that a read may still reach (the spec's overrun limit)."""
    return SBUF_WORD_SAMPLES * cfg["sbuf_words"] - SBUF_GUARD_SAMPLES
