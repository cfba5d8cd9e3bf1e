"""RF stimulus of the tests, built with the reference model's signal generator: composite signals
of several GPS L1 C/A satellites with their own code delay, attenuation, Doppler and data bits,
plus Gaussian noise, quantized to the port's sign/magnitude codes; uniform codes; noise with
pulses."""

from __future__ import annotations

import numpy as np

import acg_model

SAMPLE_HZ = 81.84e6


def satellites(rng: np.random.Generator, count: int, prns=(1, 7, 13, 22, 31)):
    """count satellites with random delay, Doppler, attenuation and data bits."""
    sats = []
    for k in range(count):
        sats.append(acg_model.Satellite(
            chips=acg_model.gps_ca_chips(prns[k % len(prns)]),
            code_phase_chips=float(rng.uniform(0, 1023)),
            doppler_hz=float(rng.uniform(-4000, 4000)),
            amplitude=float(10 ** (-rng.uniform(0, 12) / 20)),
            data_bits=rng.integers(0, 2, 8, dtype=np.uint8),
            bit_period_codes=1,
            carrier_phase_cycles=float(rng.uniform(0, 1))))
    return sats


def composite_codes(seed: int, n_samples: int, bits: int, port_bits: int, n_sats: int = 4,
                    noise_sigma: float = 1.0, scale: float = 2.0):
    """(i_codes, q_codes) of a composite signal at the full sample rate."""
    rng = np.random.default_rng(seed)
    x = acg_model.composite(satellites(rng, n_sats), SAMPLE_HZ, n_samples, noise_sigma, seed)
    return acg_model.quantize_signmag(x, bits, scale, port_bits=port_bits)


def uniform_codes(seed: int, n_samples: int, bits: int, port_bits: int):
    """Every code of the width with equal probability: full-scale levels for saturation and
    rounding, and every histogram bin."""
    rng = np.random.default_rng(seed)
    shift = port_bits - bits
    i_codes = (rng.integers(0, 1 << bits, n_samples, dtype=np.uint8) << shift).astype(np.uint8)
    q_codes = (rng.integers(0, 1 << bits, n_samples, dtype=np.uint8) << shift).astype(np.uint8)
    return i_codes, q_codes


def pulse_codes(seed: int, n_samples: int, bits: int, port_bits: int, rate: float = 0.01):
    """Low-level noise with sparse full-scale pulses, for pulse blanking."""
    rng = np.random.default_rng(seed)
    x = 0.8 * (rng.standard_normal(n_samples) + 1j * rng.standard_normal(n_samples))
    pulses = rng.random(n_samples) < rate
    x[pulses] = 40.0 * np.exp(2j * np.pi * rng.random(int(pulses.sum())))
    return acg_model.quantize_signmag(x, bits, 1.0, port_bits=port_bits)


def codes_of(kind: str, seed: int, n_samples: int, bits: int, port_bits: int):
    """Stimulus by name: composite, uniform or pulses."""
    if kind == "composite":
        return composite_codes(seed, n_samples, bits, port_bits)
    if kind == "uniform":
        return uniform_codes(seed, n_samples, bits, port_bits)
    if kind == "pulses":
        return pulse_codes(seed, n_samples, bits, port_bits)
    raise ValueError(f"unknown stimulus {kind!r}")
