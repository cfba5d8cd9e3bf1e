"""A slow, scalar re-derivation of the acquisition dwell of the acquisition unit page, written
apart from the model (it imports nothing from acg_model) for small cases: every correlator
sample, replica bit, partial correlation, rotation and memory update is a Python integer
computed from the page's formulas one at a time, in the order the page states them.
"""

from __future__ import annotations

import math

M32 = (1 << 32) - 1
CB = [2, 1, -1, -2, -2, -1, 1, 2]
SB = [1, 2, 2, 1, -1, -2, -2, -1]


def _half_away(x: float) -> int:
    return int(math.copysign(math.floor(abs(x) + 0.5), x))


COS = [_half_away(63 * math.cos(2 * math.pi * (k + 0.5) / 64)) for k in range(64)]
SIN = [_half_away(63 * math.sin(2 * math.pi * (k + 0.5) / 64)) for k in range(64)]


def sat(v: int, bits: int) -> int:
    lim = (1 << (bits - 1)) - 1
    return max(-lim, min(lim, v))


def usat(v: int, bits: int) -> int:
    return max(0, min((1 << bits) - 1, v))


def slow_dwell(si, sq, p: dict) -> dict:
    """si, sq: band samples (sequences indexed by absolute band sample index); p: S, T, B, n0,
    rate, groups, code_rate, dopp_centre, dopp_step (32-bit patterns or signed), qthr,
    phase_count, ncoh, ncnc, thr, bypass, rho (per group, chips x 2^32), chips (per group, 0/1
    lists), boc (per group). Returns final {(g, h, b): N}, coherent [{(g, h, b): (I, Q)}] per
    interval, dump [(g, h, b)] in dump order, peaks [(g, h, b, N)], floor, detected, rho_end,
    wrap [(found, m, p)]. coh_bits and ncoh_bits (default 24 and 32) narrow the saturations
    for a test that wants them to act in a short dwell."""
    coh_bits = p.get("coh_bits", 24)
    ncoh_bits = p.get("ncoh_bits", 32)
    S, T, B = p["S"], p["T"], p["B"]
    A = 4 >> p["rate"]
    G = 1 << p["groups"]
    C = S // G
    H = C * T
    N = p["ncoh"] * p["ncnc"]
    rc = A * p["code_rate"]
    n_x = N * T + T - 1

    # Input stage, sample by sample.
    wc = (A * p["dopp_centre"]) % (1 << 32)
    x = []
    for m in range(n_x):
        ui = 0
        uq = 0
        for a in range(A):
            ui += si[p["n0"] + A * m + a]
            uq += sq[p["n0"] + A * m + a]
        theta = (m * wc) % (1 << 32)
        k = theta >> 26
        vi = ui * COS[k] + uq * SIN[k]
        vq = uq * COS[k] - ui * SIN[k]
        comp = []
        for v in (vi, vq):
            sg = 1 if v < 0 else 0
            mg = 1 if abs(v) >= p["qthr"] else 0
            comp.append((1 - 2 * sg) * (1 + 2 * mg))
        x.append(tuple(comp))

    # Replica bit r_g(m), m = 0 .. (N + C - 1) T - 1.
    def replica(g: int, m: int) -> int:
        code_len = len(p["chips"][g])
        phase = (p["rho"][g] + m * rc) % (code_len << 32)
        bit = p["chips"][g][phase >> 32]
        if p["boc"][g]:
            bit ^= (phase >> 31) & 1
        return bit

    reps = [[replica(g, m) for m in range((N + C - 1) * T)] for g in range(G)]

    def wb(b: int) -> int:
        return (A * (b - B // 2) * p["dopp_step"]) % (1 << 32)

    coh = {}
    coherent = []
    ncm = {}
    for q in range(p["ncnc"]):
        for j in range(q * p["ncoh"], (q + 1) * p["ncoh"]):
            for s in range(S):
                g = s // C
                c = s % C
                for d in range(T):
                    zi = 0
                    zq = 0
                    for k in range(T):
                        r = 1 - 2 * reps[g][(j + c) * T + k]
                        zi += x[j * T + d + k][0] * r
                        zq += x[j * T + d + k][1] * r
                    h = c * T + (T - 1 - d)
                    i = j * T + d
                    for b in range(B):
                        phi = (i * wb(b)) % (1 << 32)
                        qq = phi >> 29
                        mi = zi * CB[qq] + zq * SB[qq]
                        mq = zq * CB[qq] - zi * SB[qq]
                        key = (g, h, b)
                        if j == q * p["ncoh"]:
                            coh[key] = (sat(mi, coh_bits), sat(mq, coh_bits))
                        else:
                            ci, cq = coh[key]
                            coh[key] = (sat(ci + mi, coh_bits), sat(cq + mq, coh_bits))
        coherent.append(dict(coh))
        if not p["bypass"]:
            for key, (ci, cq) in coh.items():
                hi = max(abs(ci), abs(cq))
                lo = min(abs(ci), abs(cq))
                a = hi + lo // 4 + lo // 8
                ncm[key] = a if q == 0 else usat(ncm[key] + a, ncoh_bits)

    # Dump order: address d, then e = s B + b in U-wide steps.
    U = min(16, S * B)
    P = S * B // U
    dump = []
    for d in range(T):
        for step in range(P):
            for e in range(step * U, step * U + U):
                s = e // B
                b = e % B
                dump.append((s // C, (s % C) * T + (T - 1 - d), b))

    peaks = []
    floor = 0
    if not p["bypass"]:
        for key in dump:
            if key[1] >= p["phase_count"]:
                continue
            v = ncm[key]
            if len(peaks) < 8 or v > peaks[-1][3]:
                pos = len(peaks)
                while pos > 0 and peaks[pos - 1][3] < v:
                    pos -= 1
                peaks.insert(pos, key + (v,))
                del peaks[8:]
        floor = sum(ncm.values()) // (S * T * B)
    detected = bool(peaks) and 16 * peaks[0][3] >= p["thr"] * floor

    rho_end = []
    wrap = []
    for g in range(G):
        span = len(p["chips"][g]) << 32
        rho_end.append((p["rho"][g] + N * T * rc) % span)
        found = (False, 0, 0)
        for m in range(H, N * T):
            if (p["rho"][g] + m * rc) // span > (p["rho"][g] + (m - 1) * rc) // span:
                found = (True, m, (p["rho"][g] + m * rc) % span)
                break
        wrap.append(found)
    return {"final": ncm, "coherent": coherent, "dump": dump, "peaks": peaks, "floor": floor,
            "detected": detected, "rho_end": rho_end, "wrap": wrap, "x": x}
