"""Acadia-GNSS transaction-level reference model, written from the specification.

Modules: params (constants), codes (spreading codes), signals (composite stimulus), frontend
(sample path), sbuf (buffer words and read status), codegen (code NCO, replica, finger
functions), lane (correlator lane, epoch outputs), loop (tracking-loop engine), lock (lock, C/N0
and bit-sync unit), records (epoch records), acq (group-correlator acquisition: descriptor,
dwell, job, queue, records; its docstring lists the API), snap (snapshot records and status).
"""

from . import (acq, codegen, codes, frontend, lane, lock, loop, params,  # noqa: F401
               records, sbuf, signals, snap)
from .codegen import (ReplicaGen, chan_cfg_errors, decode_finger_func,  # noqa: F401
                      encode_finger_func, finger_weights_from_profile, profile_regs,
                      strobe_weights)
from .codes import (e1c_secondary, e5a_i_secondary, e5a_q_secondary,  # noqa: F401
                    gal_e5a_i_chips, gal_e5a_i_gen_cfg, gal_e5a_q_chips, gal_e5a_q_gen_cfg,
                    gold_chips, gps_ca_chips, gps_ca_gen_cfg, gps_l5_i5_chips,
                    gps_l5_i5_gen_cfg, gps_l5_q5_chips, gps_l5_q5_gen_cfg, make_chan_cfg,
                    mcode_words, nh10, nh20, sec_code_word)
from .frontend import FeResult, FrontEnd  # noqa: F401
from .lane import COS_TABLE, SIN_TABLE, CarrierNco, LaneModel, run_channel  # noqa: F401
from .loop import LoopEngine, LoopRegs, cordic_angle  # noqa: F401
from .records import pack_epoch_record, unpack_epoch_record  # noqa: F401
from .sbuf import SampleBuffer, pack_words, read_status, unpack_words  # noqa: F401
from .signals import Satellite, composite, quantize_signmag  # noqa: F401
