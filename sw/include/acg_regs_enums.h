// Acadia-GNSS register field encodings. Generated from rtl/regs/acg_regs.rdl by rtl/regs/gen_regs.py (make regs); do not edit.

#ifndef ACG_REGS_ENUMS_H
#define ACG_REGS_ENUMS_H

enum acq_status_e {
  ACG_ACQ_DONE = 0,
  ACG_ACQ_DETECTED = 1,
  ACG_ACQ_HANDED_OVER = 2,
  ACG_ACQ_NOT_CONFIRMED = 3,
  ACG_ACQ_NO_CHANNEL = 4,
  ACG_ACQ_NO_BOUNDARY = 5,
  ACG_ACQ_OVERRUN = 6,
  ACG_ACQ_BAND_STOPPED = 7,
  ACG_ACQ_START_INVALID = 8,
  ACG_ACQ_READ_ERROR = 9,
  ACG_ACQ_HO_CFG_ERROR = 10,
  ACG_ACQ_BAD_RATE = 16,
  ACG_ACQ_BAD_MODE = 17,
  ACG_ACQ_BAD_BAND = 18,
  ACG_ACQ_BAD_COUNT = 19,
  ACG_ACQ_BAD_RANGE = 20,
  ACG_ACQ_BAD_CODE = 21,
};

enum axi_resp_e {
  ACG_RESP_OKAY = 0,
  ACG_RESP_EXOKAY = 1,
  ACG_RESP_SLVERR = 2,
  ACG_RESP_DECERR = 3,
};

enum chan_cmd_op_e {
  ACG_CHAN_CMD_NONE = 0,
  ACG_CHAN_CMD_START = 1,
  ACG_CHAN_CMD_STOP = 2,
  ACG_CHAN_CMD_SHADOW = 3,
  ACG_CHAN_CMD_READ = 4,
  ACG_CHAN_CMD_HANDOVER = 5,
};

enum chan_state_e {
  ACG_CHAN_IDLE = 0,
  ACG_CHAN_STARTING = 1,
  ACG_CHAN_RUNNING = 2,
  ACG_CHAN_OVERRUN = 3,
  ACG_CHAN_CFG_ERROR = 4,
  ACG_CHAN_QUIESCED = 5,
};

enum code_src_e {
  ACG_CODE_SRC_LFSR = 0,
  ACG_CODE_SRC_MEMORY = 1,
};

enum decim_e {
  ACG_DECIM1 = 0,
  ACG_DECIM2 = 1,
  ACG_DECIM4 = 2,
  ACG_DECIM5 = 3,
  ACG_DECIM10 = 4,
  ACG_DECIM20 = 5,
  ACG_DECIM40 = 6,
};

enum finger_weight_e {
  ACG_WEIGHT_ZERO = 0,
  ACG_WEIGHT_PLUS1 = 1,
  ACG_WEIGHT_PLUS2 = 2,
  ACG_WEIGHT_MINUS2 = 6,
  ACG_WEIGHT_MINUS1 = 7,
};

enum lock_cmd_op_e {
  ACG_LOCK_CMD_NONE = 0,
  ACG_LOCK_CMD_WRITE = 1,
  ACG_LOCK_CMD_READ = 2,
  ACG_LOCK_CMD_RESET = 3,
};

enum lock_mode_e {
  ACG_LOCK_MODE_NONE = 0,
  ACG_LOCK_MODE_SEARCH = 1,
  ACG_LOCK_MODE_CODE = 2,
  ACG_LOCK_MODE_BAD = 3,
};

enum loop_cmd_op_e {
  ACG_LOOP_CMD_NONE = 0,
  ACG_LOOP_CMD_WRITE = 1,
  ACG_LOOP_CMD_READ = 2,
  ACG_LOOP_CMD_RESET = 3,
  ACG_LOOP_CMD_READ_PENDING = 4,
};

enum loop_timing_e {
  ACG_LOOP_TIMING_NOW = 0,
  ACG_LOOP_TIMING_COMMIT = 1,
  ACG_LOOP_TIMING_EPOCH = 2,
  ACG_LOOP_TIMING_BAD = 3,
};

enum rf_fmt_e {
  ACG_RF_FMT2_BIT = 0,
  ACG_RF_FMT4_BIT = 1,
};

enum tap_spacing_e {
  ACG_TAP_SPACING0 = 0,
  ACG_TAP_SPACING1 = 1,
  ACG_TAP_SPACING2 = 2,
  ACG_TAP_SPACING3 = 3,
};

#endif  // ACG_REGS_ENUMS_H
