# HDR block transaction-level model

from dataclasses import dataclass, field

import numpy as np

RECIP = np.array([0, 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641], dtype=np.int64)
TONE_KNOTS = 74
LINEAR_BITS = 20
STATS_BYTES = 272

# Curve fields as stored: (knots, field mask, largest stored value)
CURVE_FIELDS = {
    "weight": (17, 0x1FF, 256),
    "ghost": (17, 0xFFF, 0xFFF),
    "tone": (74, 0xFFF, 0xFFF),
    "sigma": (33, 0xFFF, 0xFFF),
    "inv_sigma": (33, 0xFFFF, 0xFFFF),
    "motion": (17, 0x7F, 64),
}


@dataclass
class Frame:
    width: int
    height: int
    cfa: int = 0
    exposures: int = 1
    ref_enable: bool = False
    bank: int = 0
    frame_id: int = 0
    e1_ratio: int = 0x100
    e2_ratio: int = 0x100


@dataclass
class Globals:
    black: tuple = (0, 0, 0, 0)
    sat_level: int = 0xFFF
    dark_level: int = 0
    sigma_k: int = 0x20


@dataclass
class Curves:
    weight: np.ndarray
    ghost: np.ndarray
    tone: np.ndarray
    sigma: np.ndarray
    inv_sigma: np.ndarray
    motion: np.ndarray

    def __post_init__(self):
        for name, (knots, mask, largest) in CURVE_FIELDS.items():
            values = np.asarray(getattr(self, name), dtype=np.int64)
            if values.shape != (knots,):
                raise ValueError(f"{name} needs {knots} knots, not {values.shape}")
            setattr(self, name, np.minimum(values & mask, largest))


@dataclass
class Result:
    out: np.ndarray
    stats: bytes
    listed: np.ndarray
    cur: np.ndarray
    linear: np.ndarray
    ref: np.ndarray
    sf: np.ndarray
    alpha: np.ndarray
    count: np.ndarray
    motion: np.ndarray
    segment: np.ndarray
    weights: list = field(default_factory=list)
    ghost_listed: np.ndarray = None
    motion_listed: np.ndarray = None
    histogram: np.ndarray = None
    saturated: int = 0
    dark: int = 0

    def stats_fields(self):
        words = np.frombuffer(self.stats, dtype="<u4")
        return {"bins": words[:64].copy(), "frame_id": int(words[64]), "saturated": int(words[65]),
                "dark": int(words[66]), "pixels": int(words[67])}


def channel_map(width, height, cfa):
    y, x = np.mgrid[0:height, 0:width]
    return 2 * ((y & 1) ^ (cfa >> 1 & 1)) + ((x & 1) ^ (cfa & 1))


def curve_num(knots, u, frac_bits):
    """Unrounded interpolation numerator, knot value times 2^frac_bits"""
    knots = np.asarray(knots, dtype=np.int64)
    u = np.asarray(u, dtype=np.int64)
    index = u >> frac_bits
    fraction = u & ((1 << frac_bits) - 1)
    low = knots[index]
    return low * (1 << frac_bits) + (knots[index + 1] - low) * fraction


def curve_interp(knots, u):
    frac_bits = 8 if len(knots) == 17 else 7
    return (curve_num(knots, u, frac_bits) + (1 << (frac_bits - 1))) >> frac_bits


def tone_segment(x):
    """Segment index and 8-bit fraction of linear values"""
    x = np.asarray(x, dtype=np.int64)
    lead = np.zeros_like(x)
    for bit in range(2, LINEAR_BITS):
        lead = np.where(x >> bit != 0, bit, lead)
    small = x < 4
    p = np.maximum(lead, 2)
    nibble = (x >> (p - 2)) & 3
    low = x & ((np.int64(1) << (p - 2)) - 1)
    fraction = np.where(p <= 10, low << np.maximum(10 - p, 0), low >> np.maximum(p - 10, 0))
    index = 4 * (p - 2) + 1 + nibble
    index = np.where(small, 0, index)
    fraction = np.where(small, x << 6, fraction)
    return index, fraction


def segment_starts():
    starts = [0]
    for p in range(2, LINEAR_BITS):
        for nibble in range(4):
            starts.append((4 + nibble) << (p - 2))
    return np.array(starts, dtype=np.int64)


def tone_map(knots, x):
    knots = np.asarray(knots, dtype=np.int64)
    index, fraction = tone_segment(x)
    low = knots[index]
    return low + (((knots[index + 1] - low) * fraction + 128) >> 8)


def motion_near_step(knots, normalized, motion_sum):
    """Pixels whose motion curve value moves by more than 1 within n +- (1 + m / 512), clamped"""
    knots = np.asarray(knots, dtype=np.int64)
    scale = 512
    top = 4095 * scale
    low = np.clip(scale * normalized - scale - motion_sum, 0, top)
    high = np.clip(scale * normalized + scale + motion_sum, 0, top)

    def value(position):
        index = np.minimum(position // (256 * scale), 15)
        return knots[index] * 256 * scale + (knots[index + 1] - knots[index]) * (position - 256 * scale * index)

    largest = np.maximum(value(low), value(high))
    smallest = np.minimum(value(low), value(high))
    for index in range(1, 16):
        inside = (low < 256 * scale * index) & (256 * scale * index < high)
        knot = knots[index] * 256 * scale
        largest = np.where(inside, np.maximum(largest, knot), largest)
        smallest = np.where(inside, np.minimum(smallest, knot), smallest)
    return largest - smallest > 256 * scale


def merge_stage(longer, v_short, ratio_short, v_long, sat_long, ratio_long, curves):
    """One merge stage: returns the merged value, the weight and the ghost-band flags"""
    scaled = (v_short * ratio_short + 128) >> 8
    diff = longer - scaled
    ghost = curve_interp(curves.ghost, v_long) * ratio_long
    excess = 256 * np.abs(diff) - ghost
    weight = np.where(sat_long, 0, np.where(excess > 0, 256, curve_interp(curves.weight, v_long)))
    merged = scaled + ((weight * diff + 128) >> 8)
    near = ~sat_long & (np.abs(excess) <= 512 + ratio_long)
    return merged, weight, near


def mirror_index(index, size):
    index = np.where(index < 0, -index, index)
    return np.where(index > size - 1, 2 * (size - 1) - index, index)


def window_taps(plane, offsets=(-2, 0, 2)):
    """Nine same-colour taps of every pixel, tap j = 3 * row + column"""
    height, width = plane.shape
    rows = np.arange(height)
    cols = np.arange(width)
    taps = []
    for dy in offsets:
        tap_rows = mirror_index(rows + dy, height)
        for dx in offsets:
            tap_cols = mirror_index(cols + dx, width)
            taps.append(plane[np.ix_(tap_rows, tap_cols)])
    return np.stack(taps)


def denoise(cur, ref, ref_enable, globals_, curves):
    taps = window_taps(cur)
    diffs = window_taps(np.abs(cur - ref))
    centre = cur

    motion_sum = diffs.sum(axis=0)
    unclamped = (motion_sum * curve_interp(curves.inv_sigma, centre)) >> 8
    normalized = np.minimum(unclamped, 4095)
    if ref_enable:
        alpha = curve_interp(curves.motion, normalized)
    else:
        alpha = np.full_like(centre, 64)

    limit = globals_.sigma_k * curve_num(curves.sigma, centre, 7)
    included = np.abs(taps - centre) * (1 << 15) <= limit
    included[4] = True
    count = included.sum(axis=0)
    total = np.where(included, taps, 0).sum(axis=0)
    sf = (total * RECIP[count] + 16384) >> 15

    out = np.clip(ref + ((alpha * (sf - ref) + 32) >> 6), 0, 4095)
    if ref_enable:
        near = motion_near_step(curves.motion, unclamped, motion_sum)
    else:
        near = np.zeros(centre.shape, dtype=bool)
    return out, sf, alpha, count, normalized, near


def statistics(frame, globals_, out, raw_e0, raw_short):
    bins = np.bincount((out >> 6).ravel(), minlength=64).astype(np.int64)
    saturated = int(np.count_nonzero(raw_e0 >= globals_.sat_level))
    dark = int(np.count_nonzero(raw_short <= globals_.dark_level))
    words = np.zeros(68, dtype="<u4")
    words[:64] = bins
    words[64] = frame.frame_id & 0xFFFF
    words[65] = saturated
    words[66] = dark
    words[67] = frame.width * frame.height
    return words.tobytes(), bins, saturated, dark


def run_frame(frame, globals_, curves, e0, e1=None, e2=None, ref=None):
    height, width = frame.height, frame.width
    exposures = [e0, e1, e2][:frame.exposures]
    if any(e is None for e in exposures):
        raise ValueError(f"frame uses {frame.exposures} exposures")
    raws = [np.asarray(e, dtype=np.int64)[:height, :width] & 0xFFF for e in exposures]

    # Black level and saturation
    black = np.asarray(globals_.black, dtype=np.int64)[channel_map(width, height, frame.cfa)]
    values = [np.maximum(raw - black, 0) for raw in raws]
    saturated = [raw >= globals_.sat_level for raw in raws]

    # Merge stages
    ratios = [0x100, frame.e1_ratio, frame.e2_ratio]
    linear = values[0]
    weights = []
    ghost_listed = np.zeros((height, width), dtype=bool)
    for stage in range(1, frame.exposures):
        linear, weight, near = merge_stage(linear, values[stage], ratios[stage], values[stage - 1],
                                           saturated[stage - 1], ratios[stage - 1], curves)
        weights.append(weight)
        ghost_listed |= near

    # Tone
    cur = tone_map(curves.tone, linear)
    segment, _ = tone_segment(linear)

    # Reference and denoise
    if frame.ref_enable:
        if ref is None:
            raise ValueError("reference enabled but no reference given")
        ref_plane = np.asarray(ref, dtype=np.int64)[:height, :width] & 0xFFF
    else:
        ref_plane = np.zeros((height, width), dtype=np.int64)
    out, sf, alpha, count, normalized, motion_listed = denoise(cur, ref_plane, frame.ref_enable, globals_, curves)

    # Statistics
    stats, bins, sat_count, dark_count = statistics(frame, globals_, out, raws[0], raws[-1])

    return Result(out=out.astype(np.uint16), stats=stats, listed=ghost_listed | motion_listed, cur=cur,
                  linear=linear, ref=ref_plane, sf=sf, alpha=alpha, count=count, motion=normalized,
                  segment=segment, weights=weights, ghost_listed=ghost_listed, motion_listed=motion_listed,
                  histogram=bins, saturated=sat_count, dark=dark_count)
