"""Pre-integration loss of the lane model against a floating-point correlation of the same
signal (acg_indep.preint_float, written from the correlator thesis, sharing no code with the
model) and against the specification's bound (architecture page, "Residual-carrier limit and
pre-integration loss").

One GPS L1 C/A satellite in a little noise, quantized to the stored levels, with a carrier the
channel's NCO follows exactly, over 24 epochs of 4,092 samples, on both configurations
(N = 16), at residual carriers of 0, 1/4, 1/2 and 1 times the limit 1 / (8 N) in both
directions, and at twice the limit. Checks:
* the floating-point correlation mixed once per window at the exact centre phase loses what
  the theory gives, |sin(pi N x) / (N sin(pi x))| (within 0.02 dB), against the per-sample
  floating-point correlation: the reference can measure the loss;
* the model's prompt power (scaled by the table amplitude 63) against the per-sample
  correlation: within the limit at most the specification's 0.29 dB (0.224 dB of
  pre-integration and 0.063 dB of the table), and within 0.07 dB of the window reference, at
  every rate including twice the limit, where the loss follows the same expression.
The worst loss within the limit is the figure.
"""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import acg_model  # noqa: E402
from acg_indep import preint_float as pf  # noqa: E402
from env.lane.lane_preint_signal import PreintSat, composite, prompt_profile  # noqa: E402

LOSS_BOUND_DB = 0.29          # the specification's pre-integration and table loss together
EPOCHS = 24
START = 500
RESULTS = {}


def loss_case(cfg_name: str, factor: float):
    lane = acg_model.LaneModel(cfg_name)
    n = lane.preint_samples
    rate = round(factor * 2 ** 32 / (8 * n))
    sat = PreintSat(prn=7, start_idx=START, carr_phase=0x1234_5678, carr_rate=rate)
    total = START + EPOCHS * 4092 + 16
    s_i, s_q = composite([sat], total, lane.comp_bits, seed=11)
    cfg, start, shadow = sat.channel()
    outs = lane.run_channel(s_i, s_q, cfg, start, [(0, shadow)],
                            {0: prompt_profile(lane.num_fingers)}, n_epochs=EPOCHS)
    assert len(outs) == EPOCHS
    epochs = [(o["start_idx"], o["end_idx"]) for o in outs]
    samples = s_i + 1j * s_q
    rep = sat.replica(total)
    phase0 = (sat.carr_phase - START * rate) % (1 << 32)   # the NCO phase at band sample 0
    ref = pf.power(pf.prompt_amplitudes(samples, rep, epochs, phase0, rate))
    win = pf.power(pf.prompt_amplitudes(samples, rep, epochs, phase0, rate, window=n))
    model = sum(o["acc_i"][0] ** 2 + o["acc_q"][0] ** 2 for o in outs) / 63.0 ** 2
    return {"x": rate / 2 ** 32, "n": n, "window": pf.loss_db(ref, win),
            "model": pf.loss_db(ref, model), "theory": pf.theory_loss_db(rate / 2 ** 32, n)}


FACTORS = (0.0, 0.25, -0.25, 0.5, -0.5, 1.0, -1.0, 2.0)


@pytest.mark.parametrize("cfg_name", ("wearable", "handset"))
@pytest.mark.parametrize("factor", FACTORS)
def test_lane_preint_loss(cfg_name, factor):
    r = loss_case(cfg_name, factor)
    RESULTS[(cfg_name, factor)] = r
    print(f"{cfg_name} x = {factor:+.2f} limit: theory {r['theory']:.4f} dB, float window "
          f"{r['window']:.4f} dB, model {r['model']:.4f} dB")
    assert abs(r["window"] - r["theory"]) <= 0.02, r
    assert abs(r["model"] - r["window"]) <= 0.07, r
    if abs(factor) <= 1.0:
        assert r["model"] <= LOSS_BOUND_DB, r
    if abs(factor) == 1.0:
        # At the limit the loss is there: a model mixing every sample would lose about 0.
        assert r["model"] >= 0.15, r


def test_lane_preint_loss_figure():
    """The worst model loss within the limit over the cases above (run after them)."""
    inside = [loss_case(c, f) if (c, f) not in RESULTS else RESULTS[(c, f)]
              for c in ("wearable", "handset") for f in FACTORS if abs(f) <= 1.0]
    worst = max(r["model"] for r in inside)
    print(f"FIGURE lane_preint_loss_model {worst:.3f} dB target <={LOSS_BOUND_DB}")
    assert worst <= LOSS_BOUND_DB
