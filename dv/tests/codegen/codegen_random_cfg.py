"""Random channel configurations of the code-generator tests (legal per the specification and
within the generator's documented limits: code_len and a nonzero lfsr_a_short at least 6)."""

from env.lane.lane_cfg import CODE_RATE_MAX


def random_lfsr_cfg(rng, code_len):
    a_len = rng.randrange(2, 15)
    b_len = rng.randrange(2, 15)
    short = 0 if rng.random() < 0.6 else rng.randrange(6, max(7, code_len))
    return {
        "code_src": 0, "code_len": code_len,
        "lfsr_a_len": a_len, "lfsr_a_taps": rng.randrange(1, 1 << a_len),
        "lfsr_a_init": rng.randrange(1, 1 << a_len), "lfsr_a_short": short,
        "lfsr_b_len": b_len, "lfsr_b_taps": rng.randrange(1, 1 << b_len),
        "lfsr_b_init": rng.randrange(1, 1 << b_len),
    }


def random_fingers(rng, num_fingers):
    fingers = []
    for _ in range(num_fingers):
        w = [0] * 16
        for j in rng.sample(range(16), rng.randrange(0, 5)):
            w[j] = rng.choice([-2, -1, 1, 2])
        fingers.append(w)
    return fingers


def random_rate(rng):
    return rng.choice([CODE_RATE_MAX, CODE_RATE_MAX - 1, rng.randrange(0x0800_0000, CODE_RATE_MAX),
                       rng.randrange(1, CODE_RATE_MAX)])


def random_channel_fields(rng, code_len_range=(6, 90), boc=None, sec=None):
    code_len = rng.randrange(*code_len_range)
    cfg = random_lfsr_cfg(rng, code_len)
    cfg["epoch_periods"] = rng.randrange(1, 5)
    cfg["boc_en"] = int(rng.random() < 0.5) if boc is None else int(boc)
    sec_len = (0 if rng.random() < 0.4 else rng.randrange(2, 40)) if sec is None else sec
    cfg["sec_len"] = sec_len
    cfg["sec_code"] = rng.getrandbits(128)
    start = {"start_idx": 0, "code_chip": rng.randrange(code_len),
             "code_frac": rng.getrandbits(32), "sec_idx": rng.randrange(max(sec_len, 1)),
             "period_idx": rng.randrange(cfg["epoch_periods"])}
    return cfg, start
