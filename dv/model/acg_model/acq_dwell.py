"""Acquisition dwell: one pass of the group correlator over band samples, bit-exact (the
acquisition unit page: input stage, replica, group correlator, hypothesis index, mixer bank,
coherent and non-coherent integration, amplitude, bypass, peak list, noise floor, detection,
dump order), vectorized with NumPy. The API is listed in acg_model.acq.
"""

from __future__ import annotations

import dataclasses
import enum

import numpy as np

from . import params
from .acq_desc import COH_WIDTH, NCOH_WIDTH, PEAK_COUNT, AcqCfg, Descriptor, mcode_bytes
from .acq_records import Peak, amplitude_map_records, complex_map_records
from .codes import gold_chips
from .lane import COS_TABLE, SIN_TABLE

MASK32 = (1 << 32) - 1


class DwellStatus(enum.IntEnum):
    """dwell_status_e."""
    OK = 0
    OVERRUN = 1
    BAND_STOPPED = 2


DWELL_OK = DwellStatus.OK
DWELL_OVERRUN = DwellStatus.OVERRUN
DWELL_BAND_STOPPED = DwellStatus.BAND_STOPPED


class AcqReadError(Exception):
    """An AXI read (descriptor or memory code) answered SLVERR (2) or DECERR (3)."""

    def __init__(self, addr: int, resp: int = 2):
        super().__init__(f"read error {resp} at {addr:#x}")
        self.addr = addr
        self.resp = resp


@dataclasses.dataclass
class Dwell:
    """One dwell (acq_job_t): absolute start n0, the job's fields, per code group g the
    replica phase rho[g] (chips x 2^32 at correlator sample 0), the chips (uint8 0/1, one code
    period) and boc_en[g]."""
    n0: int
    rate: int
    groups: int
    code_rate: int
    dopp_centre: int
    dopp_step: int
    qthr: int
    phase_count: int
    ncoh: int
    ncnc: int
    rho: list
    chips: list
    boc_en: list
    thr: int = 0
    map_shift: int = 0
    map_dump: int = 0
    bypass: int = 0
    band: int = 0
    tag: int = 0
    confirm: int = 0


@dataclasses.dataclass
class Wrap:
    """First code-period start of a group's replica at or after m = H: found, m_w, p_w."""
    found: bool
    m: int = 0
    p: int = 0


@dataclasses.dataclass
class DwellResult:
    status: DwellStatus
    final: np.ndarray | None
    coherent: list
    peaks: list
    floor: int
    detected: bool
    rho_end: list
    wrap: list
    records: list
    intervals_done: int
    mac_cycles: int | None
    groups: int = 0
    cfg: AcqCfg | None = None
    x: tuple | None = None

    def map(self) -> np.ndarray | None:
        """The final map by code, hypothesis and bin, (G, H, B)."""
        if self.final is None:
            return None
        return map_by_hypothesis(self.final, self.cfg, self.groups)


# ---- Tables and small helpers ------------------------------------------------------------------
# Mixer-bank staircase: eight phases of magnitude sqrt(5), index phi[31:29].
CB_TABLE = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SB_TABLE = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)
COH_MAX = (1 << (COH_WIDTH - 1)) - 1
NCOH_MAX = (1 << NCOH_WIDTH) - 1
BLOCK_CHUNK = 32  # blocks per vectorized step (memory bound: chunk x T x T floats)


def _band_samples(samples, band: int):
    """(I, Q) int64 arrays of the job's band from a complex array, an (I, Q) pair or a dict
    band -> either."""
    if isinstance(samples, dict):
        samples = samples[band]
    if isinstance(samples, tuple):
        si = np.asarray(samples[0], dtype=np.int64)
        sq = np.asarray(samples[1], dtype=np.int64)
    else:
        arr = np.asarray(samples)
        if np.iscomplexobj(arr):
            si = arr.real.astype(np.int64)
            sq = arr.imag.astype(np.int64)
            if np.any(si != arr.real) or np.any(sq != arr.imag):
                raise ValueError("band samples must be integers")
        else:
            raise ValueError("band samples: a complex array or an (I, Q) pair")
    return si, sq


def _span(code_len: int) -> int:
    return int(code_len) << 32


# ---- Dwell description -------------------------------------------------------------------------


def load_codes(desc: Descriptor, cfg, mem=None) -> list[np.ndarray]:
    """The G codes of a descriptor as the code load puts them in the code RAM: LFSR codes from
    the dual-LFSR generator, memory codes from code_len / 8 bytes at mcode_addr (chip k is bit
    k mod 8 of byte k / 8). A memory read error raises AcqReadError."""
    chips = []
    for g in range(desc.G):
        code = desc.codes[g]
        code_len = int(code.code_len)
        if int(code.code_src) == params.CODE_SRC_MEMORY:
            if mem is None:
                raise ValueError("a memory code needs mem (an object with read(addr, length))")
            raw = bytes(mem.read(int(code.mcode_addr), mcode_bytes(code_len)))
            bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
            chips.append(bits[:code_len].astype(np.uint8))
        else:
            chips.append(gold_chips(code.gen_cfg()))
    return chips


def dwell_from_descriptor(desc: Descriptor, cfg, n0: int, mem=None, chips=None) -> Dwell:
    """The detection dwell of an accepted descriptor starting at band sample n0."""
    if chips is None:
        chips = load_codes(desc, cfg, mem)
    rho = ((int(desc.rho_chip) << 32) | int(desc.rho_frac))
    G = desc.G
    return Dwell(n0=int(n0), rate=int(desc.rate), groups=int(desc.groups),
                 code_rate=int(desc.code_rate), dopp_centre=int(desc.dopp_centre) & MASK32,
                 dopp_step=int(desc.dopp_step) & MASK32, qthr=int(desc.qthr),
                 phase_count=int(desc.phase_count), ncoh=int(desc.ncoh), ncnc=int(desc.ncnc),
                 rho=[rho] * G, chips=list(chips), boc_en=[int(desc.codes[g].boc_en)
                                                          for g in range(G)],
                 thr=int(desc.thr), map_shift=int(desc.map_shift), map_dump=int(desc.map_dump),
                 bypass=int(desc.bypass), band=int(desc.band), tag=int(desc.tag))


def confirmation_dwell(det: Dwell, rho_end: list, cfg) -> Dwell:
    """The confirmation dwell: n1 = n0 + A N T, rho_g replaced by P_g(N T) of the detection;
    it dumps no map."""
    cfg = AcqCfg.from_cfg(cfg)
    A = 4 >> det.rate
    return dataclasses.replace(det, n0=det.n0 + A * det.ncoh * det.ncnc * cfg.T,
                               rho=list(rho_end), confirm=1, map_dump=0)


# ---- Input stage -------------------------------------------------------------------------------


def correlator_samples(samples, dwell: Dwell, count: int) -> tuple[np.ndarray, np.ndarray]:
    """x[m] for m = 0 .. count-1 (I, Q in {-3, -1, +1, +3}): the sum of A band samples from
    n0 + A m, the centre carrier removed with the lane's table at theta = (m Wc) mod 2^32,
    k = theta[31:26], then the two-bit requantization with qthr."""
    si, sq = _band_samples(samples, dwell.band)
    A = 4 >> dwell.rate
    lo = int(dwell.n0)
    hi = lo + A * count
    if lo < 0 or hi > len(si):
        raise ValueError(f"the dwell reads band samples {lo} .. {hi - 1}, "
                         f"the array holds 0 .. {len(si) - 1}")
    ui = si[lo:hi].reshape(count, A).sum(axis=1)
    uq = sq[lo:hi].reshape(count, A).sum(axis=1)
    wc = (A * int(dwell.dopp_centre)) & MASK32
    theta = (np.arange(count, dtype=np.int64) * wc) & MASK32
    k = theta >> (32 - params.CARR_TABLE_IDX_WIDTH)
    c = COS_TABLE[k]
    s = SIN_TABLE[k]
    vi = ui * c + uq * s
    vq = uq * c - ui * s
    return _requantize(vi, dwell.qthr), _requantize(vq, dwell.qthr)


def _requantize(v: np.ndarray, qthr: int) -> np.ndarray:
    sign = 1 - 2 * (v < 0).astype(np.int64)
    mag = 1 + 2 * (np.abs(v) >= int(qthr)).astype(np.int64)
    return sign * mag


# ---- Replica -----------------------------------------------------------------------------------


def replica_phases(dwell: Dwell, g: int, m0: int, n: int) -> np.ndarray:
    """P_g(m) = (rho_g + m Rc) mod (code_len 2^32) for m = m0 .. m0+n-1 (int64)."""
    A = 4 >> dwell.rate
    rc = A * int(dwell.code_rate)
    span = _span(len(dwell.chips[g]))
    rho = int(dwell.rho[g])
    if rho + (m0 + n) * rc >= 1 << 62:
        raise ValueError("dwell too long for int64 code phases")
    return (rho + (m0 + np.arange(n, dtype=np.int64)) * rc) % span


def replica_bits(dwell: Dwell, g: int, m0: int, n: int) -> np.ndarray:
    """r_g(m) for m = m0 .. m0+n-1: chip_g(P[45:32]) XOR (boc_en AND P[31]); 1 means -1."""
    phase = replica_phases(dwell, g, m0, n)
    bits = dwell.chips[g][phase >> 32].astype(np.uint8)
    if int(dwell.boc_en[g]):
        bits ^= ((phase >> 31) & 1).astype(np.uint8)
    return bits


def replica_end(dwell: Dwell, cfg) -> list[int]:
    """P_g(N T) of every group: the confirmation's rho_g."""
    cfg = AcqCfg.from_cfg(cfg)
    A = 4 >> dwell.rate
    m = dwell.ncoh * dwell.ncnc * cfg.T
    return [(int(dwell.rho[g]) + m * A * int(dwell.code_rate)) % _span(len(dwell.chips[g]))
            for g in range(len(dwell.chips))]


def replica_wrap(dwell: Dwell, cfg, g: int) -> Wrap:
    """The first m >= H with floor((rho_g + m Rc) / span) > floor((rho_g + (m-1) Rc) / span)
    and the code phase there, searched over the dwell's replica m < N T."""
    cfg = AcqCfg.from_cfg(cfg)
    A = 4 >> dwell.rate
    rc = A * int(dwell.code_rate)
    span = _span(len(dwell.chips[g]))
    rho = int(dwell.rho[g])
    H = cfg.H(dwell.groups)
    if rc == 0:
        return Wrap(False)
    target = ((rho + (H - 1) * rc) // span + 1) * span
    m = -(-(target - rho) // rc)
    if m >= dwell.ncoh * dwell.ncnc * cfg.T:
        return Wrap(False)
    return Wrap(True, m, (rho + m * rc) % span)


# ---- Group correlator and mixer bank -----------------------------------------------------------


def partial_correlations(xi: np.ndarray, xq: np.ndarray, dwell: Dwell, cfg, j0: int,
                         nblk: int) -> tuple[np.ndarray, np.ndarray]:
    """Z_s(j, d) for blocks j = j0 .. j0+nblk-1, as (nblk, T, S) int64 I and Q:
    Z_s(j, d) = sum_k x[j T + d + k] (1 - 2 r_g((j + c) T + k)), s = g C + c."""
    cfg = AcqCfg.from_cfg(cfg)
    S, T = cfg.S, cfg.T
    G = 1 << dwell.groups
    C = S // G
    # Replica blocks j0 .. j0+nblk+C-2 of every group, +-1.
    rep = np.empty((nblk, T, S), dtype=np.float64)
    for g in range(G):
        bits = replica_bits(dwell, g, j0 * T, (nblk + C - 1) * T)
        blocks = (1.0 - 2.0 * bits).reshape(nblk + C - 1, T)
        for c in range(C):
            rep[:, :, g * C + c] = blocks[c:c + nblk]
    out = []
    for x in (xi, xq):
        seg = np.ascontiguousarray(x[j0 * T:(j0 + nblk) * T + T - 1], dtype=np.float64)
        win = np.lib.stride_tricks.as_strided(
            seg, shape=(nblk, T, T), strides=(T * seg.itemsize, seg.itemsize, seg.itemsize),
            writeable=False)
        # Sums of at most 3 T products of small integers: exact in float64.
        out.append(np.rint(np.matmul(win, rep)).astype(np.int64))
    return out[0], out[1]


def bin_words(dwell: Dwell, cfg) -> np.ndarray:
    """Wb = (A (b - B/2) dopp_step) mod 2^32 for b = 0 .. B-1."""
    cfg = AcqCfg.from_cfg(cfg)
    A = 4 >> dwell.rate
    step = params.to_signed(int(dwell.dopp_step), 32)
    return np.array([(A * (b - cfg.B // 2) * step) & MASK32 for b in range(cfg.B)],
                    dtype=np.int64)


def mix(zi: np.ndarray, zq: np.ndarray, dwell: Dwell, cfg, j0: int):
    """M for every bin, (nblk, T, S, B) I and Q: phi = (i Wb) mod 2^32 at i = j T + d,
    q = phi[31:29], M_I = Z_I CB[q] + Z_Q SB[q], M_Q = Z_Q CB[q] - Z_I SB[q]."""
    cfg = AcqCfg.from_cfg(cfg)
    nblk, T = zi.shape[0], cfg.T
    i = (j0 * T + np.arange(nblk * T, dtype=np.int64)).reshape(nblk, T)
    phi = (i[:, :, None] * bin_words(dwell, cfg)[None, None, :]) & MASK32
    q = phi >> 29
    cb = CB_TABLE[q][:, :, None, :]
    sb = SB_TABLE[q][:, :, None, :]
    zi4 = zi[:, :, :, None]
    zq4 = zq[:, :, :, None]
    return zi4 * cb + zq4 * sb, zq4 * cb - zi4 * sb


def _sat_accumulate(acc, m: np.ndarray, first: bool) -> np.ndarray:
    """Blocks m (n, T, S, B) added in order to acc with sat_24 after every addition; the
    interval's first block writes sat_24(M)."""
    if first:
        acc = np.clip(m[0], -COH_MAX, COH_MAX)
        m = m[1:]
    if len(m) == 0:
        return acc
    path = acc[None] + np.cumsum(m, axis=0)
    if np.abs(path).max() <= COH_MAX:
        return path[-1]
    for blk in m:
        acc = np.clip(acc + blk, -COH_MAX, COH_MAX)
    return acc


def amplitude(ci: np.ndarray, cq: np.ndarray) -> np.ndarray:
    """a = max + floor(min / 4) + floor(min / 8) of |C_I|, |C_Q|."""
    ai = np.abs(ci)
    aq = np.abs(cq)
    hi = np.maximum(ai, aq)
    lo = np.minimum(ai, aq)
    return hi + (lo >> 2) + (lo >> 3)


# ---- Hypotheses, peaks, floor ------------------------------------------------------------------


def dump_order_hypotheses(cfg, groups: int) -> tuple[np.ndarray, np.ndarray, np.ndarray]:
    """(g, h, b) of every entry of a map in memory order (T, S, B): address d, section
    s = g C + c, bin b; h = c T + (T - 1 - d)."""
    cfg = AcqCfg.from_cfg(cfg)
    S, T, B = cfg.S, cfg.T, cfg.B
    C = S >> groups
    d = np.arange(T)[:, None, None]
    s = np.arange(S)[None, :, None]
    b = np.arange(B)[None, None, :]
    shape = (T, S, B)
    g = np.broadcast_to(s // C, shape)
    h = np.broadcast_to((s % C) * T + (T - 1 - d), shape)
    return g, h, np.broadcast_to(b, shape)


def map_by_hypothesis(final: np.ndarray, cfg, groups: int) -> np.ndarray:
    """A (T, S, B) map in memory order as (G, H, B) by code and hypothesis."""
    cfg = AcqCfg.from_cfg(cfg)
    G = 1 << groups
    C = cfg.S // G
    by = final.reshape(cfg.T, G, C, cfg.B).transpose(1, 2, 0, 3)[:, :, ::-1, :]
    return np.ascontiguousarray(by).reshape(G, C * cfg.T, cfg.B)


def peak_list(final: np.ndarray, cfg, groups: int, phase_count: int) -> list[Peak]:
    """The eight largest N with h < phase_count, largest first; among equal values the one
    dumped first ranks higher (a stable descending order of the dump sequence)."""
    g, h, b = dump_order_hypotheses(cfg, groups)
    flat = final.reshape(-1)
    idx = np.nonzero(h.reshape(-1) < int(phase_count))[0]
    order = idx[np.argsort(-flat[idx], kind="stable")[:PEAK_COUNT]]
    gf, hf, bf = g.reshape(-1), h.reshape(-1), b.reshape(-1)
    return [Peak(int(gf[e]), int(hf[e]), int(bf[e]), int(flat[e])) for e in order]


def noise_floor(final: np.ndarray, cfg) -> int:
    """floor(sum of N over the S T B hypotheses / 2^log2(S T B))."""
    cfg = AcqCfg.from_cfg(cfg)
    total = int(final.sum(dtype=np.int64))
    return total >> (cfg.bins_total.bit_length() - 1)


def detects(peaks: list[Peak], floor: int, thr: int) -> bool:
    """16 N_peak0 >= thr F (thr 12.4 fixed point), with at least one peak."""
    return bool(peaks) and 16 * peaks[0].amp >= int(thr) * int(floor)


# ---- Dwell -------------------------------------------------------------------------------------


def dwell_samples(dwell: Dwell, cfg) -> tuple[int, int]:
    """First and last band sample index a dwell reads: n0 .. n0 + A (N T + T - 1) - 1."""
    cfg = AcqCfg.from_cfg(cfg)
    A = 4 >> dwell.rate
    n = dwell.ncoh * dwell.ncnc * cfg.T + cfg.T - 1
    return dwell.n0, dwell.n0 + A * n - 1


def intervals_before(dwell: Dwell, cfg, first_bad: int) -> int:
    """Coherent intervals whose band samples all lie before first_bad."""
    cfg = AcqCfg.from_cfg(cfg)
    A = 4 >> dwell.rate
    done = 0
    for q in range(dwell.ncnc):
        last = dwell.n0 + A * ((q + 1) * dwell.ncoh * cfg.T + cfg.T - 1) - 1
        if last >= first_bad:
            break
        done += 1
    return done


def run_dwell(samples, dwell: Dwell, cfg=None, abort=None, keep: bool = False) -> DwellResult:
    """One pass through the correlator (see the module docstring for the result)."""
    cfg = AcqCfg.from_cfg(cfg)
    S, T, B = cfg.S, cfg.T, cfg.B
    G = 1 << dwell.groups
    if len(dwell.chips) != G or len(dwell.rho) != G or len(dwell.boc_en) != G:
        raise ValueError("a dwell has chips, rho and boc_en for each of its G codes")
    if S % G:
        raise ValueError("G must divide S")
    ncoh, ncnc = int(dwell.ncoh), int(dwell.ncnc)
    if ncoh < 1 or ncnc < 1:
        raise ValueError("ncoh and ncnc must be at least 1")
    status = DwellStatus.OK
    n_int = ncnc
    if abort is not None:
        first_bad, kind = int(abort[0]), DwellStatus(abort[1])
        if kind == DwellStatus.OK:
            raise ValueError("an abort needs DWELL_OVERRUN or DWELL_BAND_STOPPED")
        if first_bad <= dwell_samples(dwell, cfg)[1]:
            status = kind
            n_int = intervals_before(dwell, cfg, first_bad)
    n_blocks = n_int * ncoh
    xi = xq = None
    if n_blocks:
        xi, xq = correlator_samples(samples, dwell, n_blocks * T + T - 1)
    coherent = []
    ncoh_map = None
    acc = None
    j = 0
    while j < n_blocks:
        q, pos = divmod(j, ncoh)
        nblk = min(BLOCK_CHUNK, ncoh - pos)
        zi, zq = partial_correlations(xi, xq, dwell, cfg, j, nblk)
        mi, mq = mix(zi, zq, dwell, cfg, j)
        first = pos == 0
        acc_i = _sat_accumulate(None if first else acc[0], mi, first)
        acc_q = _sat_accumulate(None if first else acc[1], mq, first)
        acc = (acc_i, acc_q)
        j += nblk
        if j % ncoh == 0:
            if dwell.bypass or keep:
                coherent.append((acc_i.copy(), acc_q.copy()))
            if not dwell.bypass:
                a = amplitude(acc_i, acc_q)
                ncoh_map = a if q == 0 else np.minimum(ncoh_map + a, NCOH_MAX)
    final = None
    peaks = []
    floor = 0
    if status == DwellStatus.OK and not dwell.bypass:
        final = ncoh_map
        peaks = peak_list(final, cfg, dwell.groups, dwell.phase_count)
        floor = noise_floor(final, cfg)
    records = dwell_records(dwell, cfg, final, coherent if dwell.bypass else [])
    return DwellResult(
        status=status, final=final, coherent=coherent, peaks=peaks, floor=floor,
        detected=detects(peaks, floor, dwell.thr), rho_end=replica_end(dwell, cfg),
        wrap=[replica_wrap(dwell, cfg, g) for g in range(G)], records=records,
        intervals_done=n_int, mac_cycles=ncoh * ncnc * T if status == DwellStatus.OK else None,
        groups=dwell.groups, cfg=cfg, x=(xi, xq) if keep else None)


def dwell_records(dwell: Dwell, cfg, final, coherent) -> list[list[int]]:
    """The map records of a dwell: the final map with map_dump (not in bypass), or every
    completed interval's coherent values in bypass."""
    cfg = AcqCfg.from_cfg(cfg)
    common = {"tag": dwell.tag, "n0": dwell.n0, "groups": dwell.groups, "rate": dwell.rate}
    out = []
    if dwell.bypass:
        for q, (ci, cq) in enumerate(coherent):
            out += complex_map_records(ci, cq, cfg, interval=q, map_shift=dwell.map_shift,
                                       **common)
    elif dwell.map_dump and final is not None:
        out += amplitude_map_records(final, cfg, map_shift=dwell.map_shift, **common)
    return out
