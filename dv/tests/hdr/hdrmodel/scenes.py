# Synthetic scenes and exposures

import numpy as np

from .model import channel_map

def natural_scene(height, width, rng, peak=3000.0, floor=40.0):
    """Smooth shading, flat patches, a disc and a fine texture, in E0 units"""
    y, x = np.mgrid[0:height, 0:width].astype(float)
    shade = floor + (peak - floor) * (0.25 + 0.5 * x / max(width - 1, 1)) * (0.6 + 0.4 * y / max(height - 1, 1))

    for _ in range(4):
        top, left = rng.integers(0, height), rng.integers(0, width)
        tall, wide = rng.integers(2, max(3, height // 2)), rng.integers(4, max(5, width // 2))
        shade[top:top + tall, left:left + wide] *= rng.uniform(0.4, 1.6)

    centre_y, centre_x = rng.uniform(0, height), rng.uniform(0, width)
    radius = max(3.0, min(height, width) / 4)
    disc = (y - centre_y) ** 2 + (x - centre_x) ** 2 < radius ** 2
    shade = np.where(disc, shade * 1.8 + 200.0, shade)

    shade *= 1.0 + 0.05 * np.sin(x / 3.0) * np.cos(y / 5.0)
    return np.clip(shade, floor, None)


def hdr_ramp(height, width, low=2, high=1 << 19):
    """Integer radiance rising log-evenly from low to high along each row, rows offset"""
    y, x = np.mgrid[0:height, 0:width].astype(float)
    position = (x + (y * width / max(height, 1)) * 0.37) % width / max(width - 1, 1)
    span = np.log2(high / low)
    return np.rint(low * 2.0 ** (span * position)).astype(np.int64)


def expose(radiance, ratio, black, cfa=0, rng=None, read_noise=0.0, electrons_per_code=4.0, gains=None):
    """Raw 12-bit samples of an exposure ratio (8.8) shorter than E0, with optional noise"""
    height, width = radiance.shape
    channels = channel_map(width, height, cfa)
    gain = np.asarray(gains if gains is not None else (1.0, 1.0, 1.0, 1.0))[channels]
    signal = radiance * gain * 256.0 / ratio
    if rng is not None:
        electrons = rng.poisson(np.maximum(signal, 0.0) * electrons_per_code)
        signal = electrons / electrons_per_code + rng.normal(0.0, read_noise, signal.shape)
    raw = np.rint(signal) + np.asarray(black, dtype=np.int64)[channels]
    return np.clip(raw, 0, 4095).astype(np.int64)


def expose_set(radiance, frame, globals_, rng=None, read_noise=0.0, electrons_per_code=4.0, gains=None):
    ratios = [0x100, frame.e1_ratio, frame.e2_ratio][:frame.exposures]
    return [expose(radiance, ratio, globals_.black, frame.cfa, rng, read_noise, electrons_per_code, gains)
            for ratio in ratios]


def random_raw(height, width, rng, low=0, high=4096):
    return rng.integers(low, high, size=(height, width), dtype=np.int64)


def shifted(radiance, dx, dy):
    return np.roll(np.roll(radiance, dy, axis=0), dx, axis=1)
