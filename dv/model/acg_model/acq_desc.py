"""Acquisition job descriptor, handover template, configuration and statuses.

The descriptor is 128 bytes (eight 128-bit beats, little-endian) with the fields of the formats
page ("Acquisition job descriptor"); the checks and statuses are those of the acquisition unit
page ("Job queue", "Statuses"). Field names of a code description are the chan_cfg_t names
where the field is handed over to a channel.
"""

from __future__ import annotations

import dataclasses
import enum

from . import params

BEAT_BITS = 128
DESC_BEATS = 8
DESC_BYTES = DESC_BEATS * params.BEAT_BYTES
CODE_DESC_MAX = 4
NUM_TEMPLATES = 4
QUEUE_DEPTH = 4
PEAK_COUNT = 8
CODE_LEN_MIN_ACQ = 32
RING_SIZE_MAX = 12
COH_WIDTH = 24
AMP_WIDTH = 25
NCOH_WIDTH = 32
MAP_WIDTH = 16
ADDR_LIMIT = 1 << 40
MCODE_ALIGN = 16
NO_CHANNEL = 0xFFFF
MAP_INTERVAL_FINAL = 0xFFFF
MAP_FMT_AMPLITUDE = 0
MAP_FMT_COMPLEX = 1

START_ABS = 0
START_BEHIND = 1


class AcqStatus(enum.IntEnum):
    """Job statuses (acquisition unit page, "Statuses")."""
    DONE = 0
    DETECTED = 1
    HANDED_OVER = 2
    NOT_CONFIRMED = 3
    NO_CHANNEL = 4
    NO_BOUNDARY = 5
    OVERRUN = 6
    BAND_STOPPED = 7
    START_INVALID = 8
    READ_ERROR = 9
    HO_CFG_ERROR = 10
    BAD_RATE = 16
    BAD_MODE = 17
    BAD_BAND = 18
    BAD_COUNT = 19
    BAD_RANGE = 20
    BAD_CODE = 21


REFUSED_STATUSES = frozenset({AcqStatus.BAD_RATE, AcqStatus.BAD_MODE, AcqStatus.BAD_BAND,
                              AcqStatus.BAD_COUNT, AcqStatus.BAD_RANGE, AcqStatus.BAD_CODE})

# ---- Configuration -----------------------------------------------------------------------------
# acg_cfg_t fields of the acquisition unit, added to the shared configuration dicts.
ACQ_FIELDS_HANDSET = {"gc_sections": 16, "gc_taps": 128, "doppler_bins": 8, "gc_codes_max": 4,
                      "acq_code_chips": 16384}
ACQ_FIELDS_WEARABLE = {"gc_sections": 2, "gc_taps": 64, "doppler_bins": 4, "gc_codes_max": 2,
                       "acq_code_chips": 4096}
ACQ_CFG_HANDSET = {**params.CFG_HANDSET, **ACQ_FIELDS_HANDSET}
ACQ_CFG_WEARABLE = {**params.CFG_WEARABLE, **ACQ_FIELDS_WEARABLE}
ACQ_CONFIGS = {"handset": ACQ_CFG_HANDSET, "wearable": ACQ_CFG_WEARABLE}


def _log2(value: int, name: str) -> int:
    if value <= 0 or value & (value - 1):
        raise ValueError(f"{name} = {value} is not a power of two")
    return value.bit_length() - 1


@dataclasses.dataclass(frozen=True)
class AcqCfg:
    """Sizes of the acquisition unit: S sections of T taps, B Doppler bins, Gmax codes, K
    code-RAM chips; U hypotheses per dump step, P dump steps per address."""
    S: int
    T: int
    B: int
    Gmax: int
    K: int
    num_bands: int
    num_channels: int
    num_lanes: int
    mcode_slots: int
    num_profiles: int

    @property
    def U(self) -> int:
        return min(16, self.S * self.B)

    @property
    def P(self) -> int:
        return self.S * self.B // self.U

    @property
    def log2_gmax(self) -> int:
        return _log2(self.Gmax, "gc_codes_max")

    @property
    def bins_total(self) -> int:
        """S T B: the parallel search bins, the hypotheses of one map."""
        return self.S * self.T * self.B

    def H(self, groups: int) -> int:
        """Hypotheses per code and bin with G = 2^groups codes."""
        return (self.S >> groups) * self.T

    @classmethod
    def from_cfg(cls, cfg=None) -> "AcqCfg":
        """From 'handset', 'wearable', a dict of acg_cfg_t fields, an AcqCfg or None
        (handset)."""
        if isinstance(cfg, AcqCfg):
            return cfg
        if cfg is None:
            cfg = "handset"
        if isinstance(cfg, str):
            cfg = ACQ_CONFIGS[cfg]
        out = cls(S=int(cfg["gc_sections"]), T=int(cfg["gc_taps"]), B=int(cfg["doppler_bins"]),
                  Gmax=int(cfg["gc_codes_max"]), K=int(cfg["acq_code_chips"]),
                  num_bands=int(cfg["num_bands"]), num_channels=int(cfg["num_channels"]),
                  num_lanes=int(cfg["num_lanes"]), mcode_slots=int(cfg["mcode_slots"]),
                  num_profiles=int(cfg["num_profiles"]))
        for name, value in (("gc_sections", out.S), ("gc_taps", out.T),
                            ("doppler_bins", out.B), ("gc_codes_max", out.Gmax)):
            _log2(value, name)
        if out.Gmax > out.S or out.B > out.T:
            raise ValueError("gc_codes_max <= gc_sections and doppler_bins <= gc_taps")
        return out


def acq_cfg(cfg=None) -> AcqCfg:
    return AcqCfg.from_cfg(cfg)


# ---- Field layout ------------------------------------------------------------------------------
# (name, lsb, width) within a beat.
BEAT0_FIELDS = (("tag", 0, 8), ("prio", 8, 3), ("band", 12, 1), ("rate", 16, 2),
                ("groups", 18, 2), ("map_dump", 20, 1), ("bypass", 21, 1), ("handover", 22, 1),
                ("start_mode", 24, 1), ("map_shift", 32, 5), ("ncoh", 48, 16),
                ("ncnc", 64, 16), ("phase_count", 80, 16), ("thr", 96, 16), ("qthr", 112, 16))
BEAT1_FIELDS = (("start_idx", 0, 48), ("dopp_centre", 64, 32), ("dopp_step", 96, 32))
BEAT2_FIELDS = (("code_rate", 0, 32), ("rho_chip", 32, 14), ("rho_frac", 64, 32))
CODE_FIELDS = (("code_src", 0, 1), ("boc_en", 1, 1), ("templ", 2, 2), ("mcode_slot", 4, 5),
               ("code_len", 16, 14), ("lfsr_a_len", 32, 4), ("lfsr_a_taps", 36, 14),
               ("lfsr_a_init", 50, 14), ("lfsr_a_short", 64, 14), ("lfsr_b_len", 78, 4),
               ("lfsr_b_taps", 82, 14), ("lfsr_b_init", 96, 14))
MCODE_ADDR_FIELD = ("mcode_addr", 64, 40)
SIGNED_FIELDS = ("dopp_centre", "dopp_step")


def put_field(value: int, lsb: int, width: int, name: str = "field") -> int:
    """value (unsigned, or signed for a signed field) placed at lsb; ValueError if it does not
    fit width bits."""
    value = int(value)
    if not -(1 << (width - 1)) <= value < (1 << width):
        raise ValueError(f"{name} = {value} does not fit {width} bits")
    return (value & ((1 << width) - 1)) << lsb


def get_field(beat: int, lsb: int, width: int) -> int:
    return (int(beat) >> lsb) & ((1 << width) - 1)


def _pack(obj, fields, signed=()) -> int:
    beat = 0
    for name, lsb, width in fields:
        value = int(getattr(obj, name))
        if name not in signed and value < 0:
            raise ValueError(f"{name} = {value} is unsigned")
        beat |= put_field(value, lsb, width, name)
    return beat


def beats_to_bytes(beats) -> bytes:
    return b"".join(int(b).to_bytes(params.BEAT_BYTES, "little") for b in beats)


def bytes_to_beats(data: bytes) -> list[int]:
    if len(data) % params.BEAT_BYTES:
        raise ValueError("data is not a whole number of beats")
    return [int.from_bytes(data[k:k + params.BEAT_BYTES], "little")
            for k in range(0, len(data), params.BEAT_BYTES)]


# ---- Descriptor --------------------------------------------------------------------------------


@dataclasses.dataclass
class CodeDesc:
    """Code description g of a descriptor (beat 3 + g). mcode_addr overlays bits [103:64] (the
    A short cycle and the B fields) and is used with code_src = 1."""
    code_src: int = params.CODE_SRC_LFSR
    boc_en: int = 0
    templ: int = 0
    mcode_slot: int = 0
    code_len: int = 1023
    lfsr_a_len: int = 2
    lfsr_a_taps: int = 0
    lfsr_a_init: int = 0
    lfsr_a_short: int = 0
    lfsr_b_len: int = 2
    lfsr_b_taps: int = 0
    lfsr_b_init: int = 0
    mcode_addr: int = 0

    @classmethod
    def lfsr(cls, gen_cfg: dict, **fields) -> "CodeDesc":
        """An LFSR code from a generator configuration (codes.gps_ca_gen_cfg and the like)."""
        keys = ("lfsr_a_len", "lfsr_a_taps", "lfsr_a_init", "lfsr_a_short", "lfsr_b_len",
                "lfsr_b_taps", "lfsr_b_init", "code_len")
        return cls(code_src=params.CODE_SRC_LFSR, **{k: int(gen_cfg[k]) for k in keys},
                   **fields)

    @classmethod
    def memory(cls, addr: int, code_len: int, **fields) -> "CodeDesc":
        return cls(code_src=params.CODE_SRC_MEMORY, mcode_addr=addr, code_len=code_len, **fields)

    def gen_cfg(self) -> dict:
        """The generator fields as codes.gold_chips takes them."""
        return {k: getattr(self, k) for k in ("lfsr_a_len", "lfsr_a_taps", "lfsr_a_init",
                                              "lfsr_b_len", "lfsr_b_taps", "lfsr_b_init",
                                              "lfsr_a_short", "code_len")}

    def encode(self) -> int:
        """The 128-bit beat. A memory code writes mcode_addr over bits [103:64]; the LFSR
        fields outside them (A length, taps, init and B init [13:8]) are written as given."""
        beat = _pack(self, CODE_FIELDS)
        if int(self.code_src) == params.CODE_SRC_MEMORY:
            name, lsb, width = MCODE_ADDR_FIELD
            beat &= ~(((1 << width) - 1) << lsb)
            beat |= put_field(self.mcode_addr, lsb, width, name)
        return beat

    @classmethod
    def decode(cls, beat: int) -> "CodeDesc":
        """Both readings of the overlaid bits are returned."""
        values = {name: get_field(beat, lsb, width) for name, lsb, width in CODE_FIELDS}
        name, lsb, width = MCODE_ADDR_FIELD
        values[name] = get_field(beat, lsb, width)
        return cls(**values)


def _default_codes() -> list:
    return [CodeDesc() for _ in range(CODE_DESC_MAX)]


@dataclasses.dataclass
class Descriptor:
    """Acquisition job descriptor (every field of the formats page). dopp_centre and dopp_step
    are taken signed or as 32-bit patterns."""
    tag: int = 0
    prio: int = 0
    band: int = 0
    rate: int = 0
    groups: int = 0
    map_dump: int = 0
    bypass: int = 0
    handover: int = 0
    start_mode: int = START_ABS
    map_shift: int = 0
    ncoh: int = 1
    ncnc: int = 1
    phase_count: int = 1
    thr: int = 0
    qthr: int = 0
    start_idx: int = 0
    dopp_centre: int = 0
    dopp_step: int = 0
    code_rate: int = 0
    rho_chip: int = 0
    rho_frac: int = 0
    codes: list = dataclasses.field(default_factory=_default_codes)

    @property
    def G(self) -> int:
        return 1 << int(self.groups)

    @property
    def A(self) -> int:
        """Band samples per correlator sample (rate 0..2)."""
        if int(self.rate) > 2:
            raise ValueError("rate 3 has no sample ratio")
        return 4 >> int(self.rate)

    @property
    def N(self) -> int:
        return int(self.ncoh) * int(self.ncnc)

    def beats(self) -> list[int]:
        if len(self.codes) != CODE_DESC_MAX:
            raise ValueError("a descriptor has four code descriptions")
        out = [_pack(self, BEAT0_FIELDS), _pack(self, BEAT1_FIELDS, SIGNED_FIELDS),
               _pack(self, BEAT2_FIELDS)]
        out += [code.encode() for code in self.codes]
        out.append(0)
        return out


def descriptor_beats(desc: Descriptor) -> list[int]:
    """The eight 128-bit beats of a descriptor (beat 7 reserved, 0)."""
    return desc.beats()


def encode_descriptor(desc: Descriptor) -> bytes:
    """The 128 bytes of a descriptor as the host writes them into the ring."""
    return beats_to_bytes(desc.beats())


def decode_descriptor(data) -> Descriptor:
    """A descriptor from 128 bytes or eight beats. Reserved bits are not read."""
    beats = bytes_to_beats(bytes(data)) if isinstance(data, (bytes, bytearray)) else list(data)
    if len(beats) != DESC_BEATS:
        raise ValueError("a descriptor is eight beats")
    values = {}
    for beat, fields in ((beats[0], BEAT0_FIELDS), (beats[1], BEAT1_FIELDS),
                         (beats[2], BEAT2_FIELDS)):
        values.update({name: get_field(beat, lsb, width) for name, lsb, width in fields})
    values["codes"] = [CodeDesc.decode(beats[3 + g]) for g in range(CODE_DESC_MAX)]
    return Descriptor(**values)


def _code_errors(code: CodeDesc, desc: Descriptor, cfg: AcqCfg, G: int) -> list[str]:
    errors = []
    code_len = int(code.code_len)
    if code_len < CODE_LEN_MIN_ACQ or code_len > cfg.K // G:
        errors.append(f"code_len {code_len} outside 32..K/G = {cfg.K // G}")
    if int(desc.code_rate) == 0 or int(desc.code_rate) > params.CODE_RATE_MAX:
        errors.append(f"code_rate {int(desc.code_rate):#x} is 0 or above CodeRateMax")
    if int(desc.rho_chip) >= code_len:
        errors.append(f"rho_chip {int(desc.rho_chip)} >= code_len")
    if int(code.code_src) == params.CODE_SRC_LFSR:
        for name in ("lfsr_a_len", "lfsr_b_len"):
            if not params.LFSR_MIN_STAGES <= int(getattr(code, name)) <= params.LFSR_MAX_STAGES:
                errors.append(f"{name} outside 2..14")
    else:
        addr = int(code.mcode_addr)
        if addr % MCODE_ALIGN:
            errors.append("memory-code address not 16-byte aligned")
        if addr + mcode_bytes(code_len) > ADDR_LIMIT:
            errors.append("memory-code bytes pass 2^40")
    if int(code.templ) >= NUM_TEMPLATES:
        errors.append("template index beyond 3")
    return errors


def mcode_bytes(code_len: int) -> int:
    """Bytes of a memory code: chip k is bit k mod 8 of byte k / 8."""
    return -(-int(code_len) // 8)


def descriptor_errors(desc: Descriptor, cfg=None) -> list[tuple[AcqStatus, str]]:
    """Every failing check as (status, reason), in the order of the specification."""
    cfg = AcqCfg.from_cfg(cfg)
    out = []
    if int(desc.rate) == 3:
        out.append((AcqStatus.BAD_RATE, "rate 3"))
    if int(desc.groups) > cfg.log2_gmax:
        out.append((AcqStatus.BAD_MODE, f"groups {int(desc.groups)} > log2 Gmax"))
    if int(desc.bypass) and int(desc.handover):
        out.append((AcqStatus.BAD_MODE, "bypass with handover"))
    if int(desc.band) >= cfg.num_bands:
        out.append((AcqStatus.BAD_BAND, f"band {int(desc.band)} >= num_bands"))
    if int(desc.ncoh) == 0 or int(desc.ncnc) == 0:
        out.append((AcqStatus.BAD_COUNT, "ncoh or ncnc is 0"))
    groups_ok = int(desc.groups) <= cfg.log2_gmax
    G = 1 << int(desc.groups)
    H = cfg.H(int(desc.groups)) if groups_ok else 0
    if int(desc.phase_count) == 0 or int(desc.phase_count) > H:
        out.append((AcqStatus.BAD_RANGE, f"phase_count {int(desc.phase_count)} outside 1..H"))
    if groups_ok:
        for g in range(G):
            for reason in _code_errors(desc.codes[g], desc, cfg, G):
                out.append((AcqStatus.BAD_CODE, f"code {g}: {reason}"))
    return out


def check_descriptor(desc: Descriptor, cfg=None) -> AcqStatus | None:
    """The status of the first failing check, or None when the descriptor is accepted."""
    errors = descriptor_errors(desc, cfg)
    return errors[0][0] if errors else None


# ---- Handover template -------------------------------------------------------------------------


@dataclasses.dataclass
class HoTemplate:
    """Handover template (registers ACQ_TEMPLATE[t]): the channel fields a descriptor does not
    carry."""
    epoch_periods: int = 1
    loop_closed: int = 0
    profile: int = 0
    tap_spacing: int = 0
    sec_len: int = 0
    sec_code: int = 0

    def regs(self) -> list[int]:
        """The five register words T0..T4."""
        t0 = (put_field(self.epoch_periods, 0, 8, "epoch_periods")
              | put_field(self.loop_closed, 8, 1, "loop_closed")
              | put_field(self.profile, 9, 3, "profile")
              | put_field(self.tap_spacing, 12, 2, "tap_spacing")
              | put_field(self.sec_len, 14, 8, "sec_len"))
        sec = int(self.sec_code)
        if not 0 <= sec < (1 << params.SEC_CODE_MAX_LEN):
            raise ValueError("sec_code is 128 bits")
        return [t0] + [(sec >> (32 * k)) & 0xFFFF_FFFF for k in range(4)]

    @classmethod
    def from_regs(cls, words) -> "HoTemplate":
        t0 = int(words[0])
        return cls(epoch_periods=get_field(t0, 0, 8), loop_closed=get_field(t0, 8, 1),
                   profile=get_field(t0, 9, 3), tap_spacing=get_field(t0, 12, 2),
                   sec_len=get_field(t0, 14, 8),
                   sec_code=sum(int(words[1 + k]) << (32 * k) for k in range(4)))


def default_templates() -> list[HoTemplate]:
    """The templates after reset: every register 0."""
    return [HoTemplate.from_regs([0] * 5) for _ in range(NUM_TEMPLATES)]
