# Typical curves and their register images

import numpy as np

from .model import LINEAR_BITS, Curves, segment_starts

BANK_OFFSETS = {"weight": 0x000, "ghost": 0x080, "tone": 0x100, "sigma": 0x300, "motion": 0x400}


def knot_inputs(knots):
    """Input value of each knot of a 17- or 33-knot curve"""
    step = 256 if knots == 17 else 128
    return step * np.arange(knots)


def tone_inputs():
    return np.append(segment_starts(), 1 << LINEAR_BITS)


def log_tone(knee=16.0, top=1 << LINEAR_BITS):
    """Log-like tone curve reaching 4095 at the linear value top"""
    inputs = np.minimum(tone_inputs(), top).astype(float)
    values = 4095.0 * np.log1p(inputs / knee) / np.log1p(top / knee)
    return np.clip(np.rint(values), 0, 4095).astype(np.int64)


def gamma_tone(gamma=0.45, top=1 << LINEAR_BITS):
    inputs = np.minimum(tone_inputs(), top).astype(float)
    return np.clip(np.rint(4095.0 * (inputs / top) ** gamma), 0, 4095).astype(np.int64)


def smooth_weight(low=2400, high=3700):
    """Full weight on the longer exposure below low, none above high, a cosine between"""
    inputs = knot_inputs(17).astype(float)
    position = np.clip((inputs - low) / (high - low), 0.0, 1.0)
    return np.rint(256.0 * 0.5 * (1.0 + np.cos(np.pi * position))).astype(np.int64)


def ghost_curve(floor=96.0, shot=6.0):
    """Threshold in codes of the longer exposure, several noise sigmas above its own noise"""
    inputs = knot_inputs(17).astype(float)
    return np.clip(np.rint(floor + shot * np.sqrt(inputs)), 0, 4095).astype(np.int64)


def sigma_pair(tone, read_noise=2.0, electrons_per_code=4.0, floor=0.5):
    """Sigma and inverse sigma knots over cur from a shot and read noise model in E0 codes"""
    tone = np.asarray(tone, dtype=float)
    inputs = tone_inputs().astype(float)
    dense = np.unique(np.concatenate([np.linspace(0, inputs[-1], 200001), inputs]))
    mapped = np.interp(dense, inputs, tone)
    slope = np.gradient(mapped, dense)
    noise = np.sqrt(read_noise ** 2 + dense / electrons_per_code)
    spread = slope * noise

    sigma = np.empty(33)
    for knot, code in enumerate(knot_inputs(33)):
        nearest = np.argmin(np.abs(mapped - min(code, tone[-1])))
        sigma[knot] = max(spread[nearest], floor)
    sigma_field = np.clip(np.rint(sigma * 16.0), 1, 0xFFF).astype(np.int64)
    inverse = np.clip(np.rint(4096.0 * 16.0 / sigma_field), 0, 0xFFFF).astype(np.int64)
    return sigma_field, inverse


def motion_curve(still=10, start=384, full=1280):
    """Blend factor: still up to n = start, rising to 64 at n = full"""
    inputs = knot_inputs(17).astype(float)
    position = np.clip((inputs - start) / (full - start), 0.0, 1.0)
    return np.rint(still + (64 - still) * position).astype(np.int64)


def typical_curves(knee=16.0, read_noise=2.0, electrons_per_code=4.0, weight=(2400, 3700), ghost=(96.0, 6.0),
                   motion=(10, 384, 1280)):
    tone = log_tone(knee)
    sigma, inverse = sigma_pair(tone, read_noise, electrons_per_code)
    return Curves(weight=smooth_weight(*weight), ghost=ghost_curve(*ghost), tone=tone, sigma=sigma,
                  inv_sigma=inverse, motion=motion_curve(*motion))


def bank_words(curves):
    """Register offset in a bank and word of every knot"""
    words = {}
    for name in ("weight", "ghost", "tone", "motion"):
        for index, value in enumerate(getattr(curves, name)):
            words[BANK_OFFSETS[name] + 4 * index] = int(value)
    for index in range(33):
        words[BANK_OFFSETS["sigma"] + 4 * index] = int(curves.sigma[index]) | int(curves.inv_sigma[index]) << 16
    return words
