"""The C driver (sw/) as a shared library: built by the Makefile's `sw` target into a given
path, loaded through ctypes, with the driver's structures mirrored field for field from
sw/include/acg_drv.h and every function's argument and result types."""

from __future__ import annotations

import ctypes as C
import pathlib
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]

ERRORS = {0: "ACG_OK", -1: "ACG_EBUS", -2: "ACG_EREFUSED", -3: "ACG_ETIMEOUT",
          -4: "ACG_EINVAL", -5: "ACG_EID", -6: "ACG_EMEM"}

u32 = C.c_uint32
i32 = C.c_int32
u64 = C.c_uint64

READ_FN = C.CFUNCTYPE(C.c_int, C.c_void_p, u32, C.POINTER(u32))
WRITE_FN = C.CFUNCTYPE(C.c_int, C.c_void_p, u32, u32)
MEM_READ_FN = C.CFUNCTYPE(C.c_int, C.c_void_p, u64, C.c_void_p, u32)
MEM_WRITE_FN = C.CFUNCTYPE(C.c_int, C.c_void_p, u64, C.c_void_p, u32)
DELAY_FN = C.CFUNCTYPE(None, C.c_void_p, u32)
RECORD_FN = C.CFUNCTYPE(None, C.c_void_p, u32, u32, u64, C.POINTER(C.c_uint8), u32)


def _struct(name: str, fields: list) -> type:
    return type(name, (C.Structure,), {"_fields_": fields})


def _u32s(*names: str) -> list:
    return [(n, u32) for n in names]


Bus = _struct("acg_bus_t", [("ctx", C.c_void_p), ("read", READ_FN), ("write", WRITE_FN),
                            ("mem_read", MEM_READ_FN), ("mem_write", MEM_WRITE_FN),
                            ("delay_ns", DELAY_FN)])
Ring = _struct("acg_ring_t", [("base", u64)] + _u32s("size_log2", "slot_bytes", "rd", "enabled"))
Dev = _struct("acg_dev_t", [("bus", Bus)] + _u32s(
    "num_ports", "num_bands", "num_lanes", "num_fingers", "num_channels", "lane_samples",
    "sbuf_comp_bits", "sbuf_words_log2", "mcode_slots", "num_profiles", "port_sample_bits",
    "gc_sections", "gc_taps_log2", "doppler_bins", "gc_codes_max", "poll_ns", "poll_limit")
    + [("ring", Ring * 3), ("acq_base", u64)]
    + _u32s("acq_size_log2", "acq_head", "last_cmd_status"))
PortCfg = _struct("acg_port_cfg_t", _u32s("fmt", "decim", "shift", "blank_thr", "blank_win",
                                          "hist_win"))
ChanCfg = _struct("acg_chan_cfg_t", _u32s(
    "band", "code_src", "mcode_slot", "code_len", "lfsr_a_len", "lfsr_b_len", "lfsr_a_taps",
    "lfsr_a_init", "lfsr_b_taps", "lfsr_b_init", "lfsr_a_short", "boc_en", "sec_len")
    + [("sec_code", u32 * 4)] + _u32s("epoch_periods", "loop_closed"))
ChanStart = _struct("acg_chan_start_t", [("start_idx", u64)] + _u32s(
    "code_chip", "code_frac", "sec_idx", "period_idx", "carr_phase"))
ChanShadow = _struct("acg_chan_shadow_t", _u32s("code_rate", "carr_rate", "profile",
                                                "tap_spacing"))
ChanStatus = _struct("acg_chan_status_t", _u32s(
    "state", "epoch", "code_chip", "code_frac", "carr_phase", "code_rate", "carr_rate",
    "late_updates") + [("next_rd_idx", u64)])
LoopParams = _struct("acg_loop_params_t", _u32s(
    "enable", "override", "pilot", "band", "fe", "fp", "fl", "lock_sel", "set_pull",
    "set_track", "set_long") + [("ratio", i32), ("carr_aid", i32), ("code_aid", i32)]
    + _u32s("carr_ovr", "code_ovr"))
Coef = _struct("acg_coef_t", _u32s("mant", "shift"))
LoopDesign = _struct("acg_loop_design_t", [
    ("bp", C.c_double), ("third", C.c_int), ("bf", C.c_double), ("fll_second", C.c_int),
    ("bc", C.c_double), ("bc_second", C.c_int), ("t", C.c_double), ("length", u32),
    ("fs_hz", C.c_double), ("spacing", C.c_double)])
LockParams = _struct("acg_lock_params_t", _u32s(
    "enable", "fl_en", "fl_auto", "mode", "fp", "ps", "win", "sym_len", "sym_ofs", "cn0_ofs")
    + [("corr", i32)])
AcqCode = _struct("acg_acq_code_t", _u32s(
    "code_src", "boc_en", "templ", "mcode_slot", "code_len", "lfsr_a_len", "lfsr_a_taps",
    "lfsr_a_init", "lfsr_a_short", "lfsr_b_len", "lfsr_b_taps", "lfsr_b_init")
    + [("mcode_addr", u64)])
AcqDesc = _struct("acg_acq_desc_t", _u32s(
    "tag", "prio", "band", "rate", "groups", "map_dump", "bypass", "handover", "start_mode",
    "map_shift", "ncoh", "ncnc", "phase_count", "thr", "qthr") + [
    ("start_idx", u64), ("dopp_centre", i32), ("dopp_step", i32)]
    + _u32s("code_rate", "rho_chip", "rho_frac") + [("code", AcqCode * 4)])
Peak = _struct("acg_acq_peak_t", _u32s("hyp", "bin", "code", "amplitude"))
JobDone = _struct("acg_job_done_t", _u32s(
    "tag", "status", "peaks", "ho_chan", "detected", "confirmed", "handed_over")
    + [("n0", u64), ("ho_start", u64)]
    + _u32s("floor", "mac_cycles", "job_cycles", "conf_floor")
    + [("peak", Peak * 8), ("conf_peak", Peak)])

SnapStatus = _struct("acg_snap_status_t", _u32s(
    "busy", "waiting", "done", "lost", "refused", "band_stopped", "aborted", "status", "seq")
    + [("first", u64), ("delivered", u32)])

PwrStatus = _struct("acg_pwr_status_t", _u32s(
    "state", "draining", "deny_reason", "acq_drained", "lanes_parked", "lock_loop_idle",
    "dma_drained", "dma_drain_blocked", "snap_idle", "accepted", "denied", "drain_cycles"))

P = C.POINTER
D = P(Dev)
SIGNATURES = {
    "acg_init": (C.c_int, [D, P(Bus)]),
    "acg_quiet": (C.c_int, [D]),
    "acg_port_config": (C.c_int, [D, u32, P(PortCfg)]),
    "acg_band_start": (C.c_int, [D, u32, u32]),
    "acg_band_stop": (C.c_int, [D, u32]),
    "acg_band_wr_idx": (C.c_int, [D, u32, P(u64)]),
    "acg_port_start_tag": (C.c_int, [D, u32, P(u64)]),
    "acg_profile_write": (C.c_int, [D, u32, u32, P(C.c_int)]),
    "acg_chan_start": (C.c_int, [D, u32, P(ChanCfg), P(ChanStart), P(ChanShadow)]),
    "acg_chan_stop": (C.c_int, [D, u32]),
    "acg_chan_shadow": (C.c_int, [D, u32, P(ChanShadow)]),
    "acg_chan_state": (C.c_int, [D, u32, P(u32)]),
    "acg_chan_read": (C.c_int, [D, u32, P(ChanStatus)]),
    "acg_loop_reset": (C.c_int, [D, u32]),
    "acg_loop_write": (C.c_int, [D, u32, P(LoopParams), u32, u32, u32]),
    "acg_loop_aiding": (C.c_int, [D, u32, i32, i32, u32, u32]),
    "acg_loop_override": (C.c_int, [D, u32, P(LoopParams), u32]),
    "acg_loop_set_write": (C.c_int, [D, u32, P(Coef), u32]),
    "acg_design_values": (C.c_int, [P(LoopDesign), P(C.c_double)]),
    "acg_coef_encode": (C.c_int, [C.c_double, P(Coef)]),
    "acg_design_set": (C.c_int, [P(LoopDesign), P(Coef)]),
    "acg_lock_write": (C.c_int, [D, u32, P(LockParams)]),
    "acg_lock_global": (C.c_int, [D, u32, u32]),
    "acg_ring_enable": (C.c_int, [D, u32, u64, u32, u32, u32]),
    "acg_ring_disable": (C.c_int, [D, u32]),
    "acg_ring_service": (C.c_int, [D, u32, RECORD_FN, C.c_void_p]),
    "acg_irq_enable": (C.c_int, [D, u32]),
    "acg_irq_service": (C.c_int, [D, RECORD_FN, C.c_void_p, P(u32)]),
    "acg_acq_desc_pack": (None, [P(AcqDesc), P(C.c_uint8)]),
    "acg_job_done_decode": (C.c_int, [P(C.c_uint8), u32, P(JobDone)]),
    "acg_acq_enable": (C.c_int, [D, u64, u32]),
    "acg_acq_disable": (C.c_int, [D]),
    "acg_acq_submit": (C.c_int, [D, P(AcqDesc)]),
    "acg_acq_pool": (C.c_int, [D, P(u32), u32]),
    "acg_acq_start_index": (C.c_int, [D, u32, u32, u32, P(u64)]),
    "acg_acq_code_phase": (u64, [P(AcqDesc), u32, u32, u64, u32, u64]),
    "acg_acq_bin_rate": (u32, [P(AcqDesc), u32, u32]),
    "acg_phase_from_prompt": (u64, [u64, u32, u32, u32, u32]),
    "acg_phase_to_prompt": (u64, [u64, u32, u32, u32, u32]),
    "acg_snap_arm": (C.c_int, [D, u32, u32, u32, u64, i32]),
    "acg_snap_abort": (C.c_int, [D]),
    "acg_snap_status": (C.c_int, [D, P(SnapStatus)]),
    "acg_snap_wait": (C.c_int, [D, P(SnapStatus)]),
    "acg_pwr_status": (C.c_int, [D, P(PwrStatus)]),
    "acg_pwr_clear_events": (C.c_int, [D]),
    "acg_pwr_drain_limit": (C.c_int, [D, u32]),
    "acg_pwr_clock_gating": (C.c_int, [D, u32]),
    "acg_pwr_counters": (C.c_int, [D, P(u64), P(u64), u32]),
    "acg_pwr_stopped_channels": (C.c_int, [D, P(u32)]),
    "acg_acq_project": (C.c_int, [D, P(AcqDesc), P(JobDone), u32, u32, u32, u32, P(ChanStart),
                                  P(ChanShadow)]),
}


def build(lib_path: pathlib.Path) -> pathlib.Path:
    """The library at lib_path, built (or found up to date) by `make sw`."""
    lib_path = pathlib.Path(lib_path).resolve()
    proc = subprocess.run(["make", "--no-print-directory", "-C", str(ROOT), "sw",
                           f"SW_LIB={lib_path}"], capture_output=True, text=True)
    if proc.returncode != 0:
        raise RuntimeError(f"make sw failed:\n{proc.stdout}{proc.stderr}")
    return lib_path


def load(lib_path: pathlib.Path) -> C.CDLL:
    lib = C.CDLL(str(lib_path))
    for name, (res, args) in SIGNATURES.items():
        fn = getattr(lib, name)
        fn.restype = res
        fn.argtypes = args
    return lib


def fill(struct_type: type, values: dict):
    """A structure from a dict of its fields (missing fields 0; lists into arrays)."""
    obj = struct_type()
    names = {f[0] for f in struct_type._fields_}
    for key, value in values.items():
        if key not in names:
            continue
        if isinstance(value, (list, tuple)):
            arr = getattr(obj, key)
            for k, v in enumerate(value):
                arr[k] = v
        else:
            setattr(obj, key, int(value) if not isinstance(value, float) else value)
    return obj


def as_dict(obj) -> dict:
    out = {}
    for name, _ in obj._fields_:
        value = getattr(obj, name)
        out[name] = list(value) if isinstance(value, C.Array) else value
    return out


def check(name: str, rc: int) -> int:
    if rc is not None and rc < 0:
        raise RuntimeError(f"{name}: {ERRORS.get(rc, rc)}")
    return rc
