# Floating-point check of the HDR algorithm

from dataclasses import dataclass

import numpy as np

TONE_TOP = float(1 << 20)


def tone_knot_inputs():
    inputs = [0.0]
    for lead in range(2, 20):
        for step in range(4):
            inputs.append(float((4 + step) * 2 ** (lead - 2)))
    inputs.append(TONE_TOP)
    return np.array(inputs)


def even_curve(knots, u):
    """Piecewise-linear curve with evenly spaced knots over a 12-bit input"""
    knots = np.asarray(knots, dtype=float)
    spacing = 4096.0 / (len(knots) - 1)
    return np.interp(np.asarray(u, dtype=float), spacing * np.arange(len(knots)), knots)


def round_half_up(value):
    return np.floor(np.asarray(value, dtype=float) + 0.5)


def colour_of(height, width, cfa):
    rows = np.arange(height)[:, None] % 2
    cols = np.arange(width)[None, :] % 2
    row_phase = (cfa >> 1) & 1
    col_phase = cfa & 1
    return 2 * (rows != row_phase) + 1 * (cols != col_phase)


def float_merge(frame, globals_, curves, raws):
    """Merged linear value in E0 units, in double precision"""
    height, width = frame.height, frame.width
    black = np.asarray(globals_.black, dtype=float)[colour_of(height, width, frame.cfa)]
    samples = [np.asarray(raw, dtype=float)[:height, :width] for raw in raws[:frame.exposures]]
    clipped = [raw >= globals_.sat_level for raw in samples]
    values = [np.maximum(raw - black, 0.0) for raw in samples]
    ratios = [1.0, frame.e1_ratio / 256.0, frame.e2_ratio / 256.0]

    merged = values[0]
    for stage in range(1, frame.exposures):
        longer = values[stage - 1]
        shorter = values[stage] * ratios[stage]
        difference = merged - shorter
        threshold = even_curve(curves.ghost, longer) * ratios[stage - 1]
        blend = round_half_up(even_curve(curves.weight, longer)) / 256.0
        blend = np.where(np.abs(difference) > threshold, 1.0, blend)
        blend = np.where(clipped[stage - 1], 0.0, blend)
        merged = shorter + blend * difference
    return merged


def float_tone(curves, linear):
    return np.interp(linear, tone_knot_inputs(), np.asarray(curves.tone, dtype=float))


def tone_slope(curves, linear):
    """Largest tone curve step per linear unit over the segments of linear - 2 to linear + 2"""
    inputs = tone_knot_inputs()
    knots = np.asarray(curves.tone, dtype=float)
    steps = np.abs(np.diff(knots)) / np.diff(inputs)
    slope = np.zeros(np.shape(linear))
    for offset in range(-2, 3):
        position = np.clip(np.asarray(linear, dtype=float) + offset, 0.0, TONE_TOP - 1)
        segment = np.clip(np.searchsorted(inputs, position, side="right") - 1, 0, len(steps) - 1)
        slope = np.maximum(slope, steps[segment])
    return slope


def float_denoise(frame, globals_, curves, cur, ref):
    """Output from integer cur and ref values, in double precision"""
    cur = np.asarray(cur, dtype=float)
    ref = np.asarray(ref, dtype=float) if frame.ref_enable else np.zeros_like(cur)

    padded = np.pad(cur, 2, mode="reflect")
    padded_diff = np.pad(np.abs(cur - ref), 2, mode="reflect")
    height, width = cur.shape
    taps = np.stack([padded[dy:dy + height, dx:dx + width] for dy in (0, 2, 4) for dx in (0, 2, 4)])
    diffs = np.stack([padded_diff[dy:dy + height, dx:dx + width] for dy in (0, 2, 4) for dx in (0, 2, 4)])

    sigma = even_curve(curves.sigma, cur) / 16.0
    inverse = even_curve(curves.inv_sigma, cur) / 4096.0
    motion = np.minimum(diffs.sum(axis=0) * inverse * 16.0, 4095.0)
    if frame.ref_enable:
        alpha = round_half_up(even_curve(curves.motion, motion)) / 64.0
    else:
        alpha = np.ones_like(cur)

    near = np.abs(taps - cur) <= (globals_.sigma_k / 16.0) * sigma
    near[4] = True
    filtered = np.where(near, taps, 0.0).sum(axis=0) / near.sum(axis=0)
    out = np.clip(ref + alpha * (filtered - ref), 0.0, 4095.0)
    return out, filtered, alpha


@dataclass
class Comparison:
    pixels: int
    listed: int
    tone_failures: int
    tone_worst: float
    denoise_failures: int
    denoise_worst: float
    first_failure: tuple

    @property
    def listed_fraction(self):
        return self.listed / self.pixels

    @property
    def passed(self):
        return self.tone_failures == 0 and self.denoise_failures == 0


def compare(frame, globals_, curves, raws, ref, result):
    """Compare the model's cur and out with the float algorithm outside the model's list"""
    linear = float_merge(frame, globals_, curves, raws)
    cur_float = float_tone(curves, linear)
    slope = tone_slope(curves, np.asarray(result.linear, dtype=float))
    tone_limit = 1.0 + np.ceil(2.0 * slope)
    tone_excess = np.abs(cur_float - result.cur) - tone_limit
    tone_bad = (tone_excess > 0) & ~result.listed

    out_float, _, _ = float_denoise(frame, globals_, curves, result.cur, ref)
    reference = np.asarray(result.ref, dtype=float)
    denoise_limit = 2.0 + np.ceil(np.abs(np.asarray(result.sf, dtype=float) - reference) / 64.0)
    denoise_excess = np.abs(out_float - np.asarray(result.out, dtype=float)) - denoise_limit
    denoise_bad = (denoise_excess > 0) & ~result.listed

    first = ()
    bad = np.argwhere(tone_bad | denoise_bad)
    if len(bad):
        y, x = bad[0]
        first = (int(x), int(y), float(linear[y, x]), int(result.linear[y, x]), float(cur_float[y, x]),
                 int(result.cur[y, x]), float(out_float[y, x]), int(result.out[y, x]))
    outside = ~result.listed
    return Comparison(
        pixels=result.listed.size,
        listed=int(np.count_nonzero(result.listed)),
        tone_failures=int(np.count_nonzero(tone_bad)),
        tone_worst=float(np.max(tone_excess[outside])) if outside.any() else 0.0,
        denoise_failures=int(np.count_nonzero(denoise_bad)),
        denoise_worst=float(np.max(denoise_excess[outside])) if outside.any() else 0.0,
        first_failure=first,
    )
