# Model against the floating-point check

import dataclasses

import numpy as np
import pytest

from hdrmodel import (Curves, Frame, Globals, expose, expose_set, gamma_tone, hdr_ramp, natural_scene, random_raw,
                      run_frame, shifted, sigma_pair, tone_inputs, typical_curves)
from hdrmodel import floatcheck

LIST_LIMIT = 0.10
GLOBALS = Globals(black=(64, 60, 58, 66), sat_level=4000, dark_level=72, sigma_k=0x20)


def random_curves(rng):
    return Curves(weight=rng.integers(0, 300, 17), ghost=rng.integers(0, 4096, 17),
                  tone=np.sort(rng.integers(0, 4096, 74)), sigma=rng.integers(1, 4096, 33),
                  inv_sigma=rng.integers(0, 65536, 33), motion=rng.integers(0, 80, 17))


def gamma_curves():
    tone = gamma_tone(0.4)
    sigma, inverse = sigma_pair(tone, read_noise=4.0, electrons_per_code=1.0)
    base = typical_curves(weight=(1800, 3200), ghost=(48.0, 3.0), motion=(4, 256, 768))
    return dataclasses.replace(base, tone=tone, sigma=sigma, inv_sigma=inverse)


CURVE_SETS = {
    "typical": lambda rng: typical_curves(),
    "gamma": lambda rng: gamma_curves(),
    "random": random_curves,
}


def natural_pair(rng, frame, noise):
    radiance = natural_scene(frame.height, frame.width, rng, peak=rng.uniform(2000, 60000))
    raws = expose_set(radiance, frame, GLOBALS, rng, read_noise=noise)
    previous = expose_set(shifted(radiance, 3, 1), frame, GLOBALS, rng, read_noise=noise)
    return raws, previous


def check(frame, globals_, curves, raws, ref, label):
    result = run_frame(frame, globals_, curves, *raws, ref=ref)
    comparison = floatcheck.compare(frame, globals_, curves, raws, ref, result)
    print(f"{label}: {comparison.listed} of {comparison.pixels} listed ({100 * comparison.listed_fraction:.2f} %), "
          f"tone margin {-comparison.tone_worst:.2f}, denoise margin {-comparison.denoise_worst:.2f}")
    assert comparison.passed, (
        f"{label}: {comparison.tone_failures} tone and {comparison.denoise_failures} denoise pixels out of "
        f"tolerance, first (x, y, float x, model x, float cur, model cur, float out, model out) "
        f"{comparison.first_failure}")
    assert comparison.listed_fraction < LIST_LIMIT, f"{label}: {comparison.listed} of {comparison.pixels} listed"
    return result


@pytest.mark.parametrize("curve_set", sorted(CURVE_SETS))
@pytest.mark.parametrize("exposures", [1, 2, 3])
@pytest.mark.parametrize("ref_enable", [False, True])
def test_natural_scene(curve_set, exposures, ref_enable):
    seed = 100 * exposures + 10 * ref_enable + sorted(CURVE_SETS).index(curve_set)
    rng = np.random.default_rng(seed)
    curves = CURVE_SETS[curve_set](rng)
    frame = Frame(width=96, height=40, cfa=seed % 4, exposures=exposures, ref_enable=ref_enable,
                  e1_ratio=0x600, e2_ratio=0x2400)
    raws, previous = natural_pair(rng, frame, noise=3.0)
    ref = None
    if ref_enable:
        ref = run_frame(dataclasses.replace(frame, ref_enable=False), GLOBALS, curves, *previous).out
    check(frame, GLOBALS, curves, raws, ref, f"natural {curve_set} {exposures} exposures ref {int(ref_enable)}")


@pytest.mark.parametrize("curve_set", ["typical", "gamma"])
def test_wide_ramp(curve_set):
    frame = Frame(width=128, height=32, cfa=1, exposures=3, e1_ratio=0x1000, e2_ratio=0x8000)
    curves = CURVE_SETS[curve_set](np.random.default_rng(5))
    radiance = hdr_ramp(frame.height, frame.width, low=64, high=1 << 19)
    check(frame, GLOBALS, curves, expose_set(radiance, frame, GLOBALS), None, f"ramp {curve_set}")


@pytest.mark.parametrize("seed", range(4))
def test_random_samples(seed):
    """Random samples and curves, with a reference near the frame's own tone output"""
    rng = np.random.default_rng(1000 + seed)
    curves = random_curves(rng)
    globals_ = Globals(black=tuple(int(b) for b in rng.integers(0, 256, 4)), sat_level=int(rng.integers(2048, 4096)),
                       dark_level=int(rng.integers(0, 512)), sigma_k=int(rng.integers(0, 256)))
    frame = Frame(width=64, height=24, cfa=seed, exposures=3, ref_enable=True,
                  e1_ratio=int(rng.integers(0x100, 0x1000)), e2_ratio=int(rng.integers(0x1000, 0x10000)))
    raws = [random_raw(frame.height, frame.width, rng) for _ in range(3)]
    plain = run_frame(dataclasses.replace(frame, ref_enable=False), globals_, curves, *raws)
    ref = np.clip(plain.cur + rng.integers(-8, 9, size=plain.cur.shape), 0, 4095)
    check(frame, globals_, curves, raws, ref, f"random {seed}")


def test_moving_edge_ghost():
    rng = np.random.default_rng(77)
    frame = Frame(width=80, height=24, cfa=0, exposures=2, ref_enable=True, e1_ratio=0x800)
    curves = typical_curves()
    radiance = np.full((frame.height, frame.width), 300.0)
    radiance[:, 30:50] = 3000.0
    e0 = expose(radiance, 0x100, GLOBALS.black, 0, rng, 2.0)
    e1 = expose(shifted(radiance, 6, 0), frame.e1_ratio, GLOBALS.black, 0, rng, 2.0)
    ref = run_frame(dataclasses.replace(frame, ref_enable=False), GLOBALS, curves, e0, e1).out
    result = check(frame, GLOBALS, curves, [e0, e1], ref, "moving edge")
    assert np.count_nonzero(result.weights[0] == 256) > 0, "the moving edge took no ghost decision"


def test_check_detects_fault():
    rng = np.random.default_rng(3)
    frame = Frame(width=48, height=16, exposures=2, e1_ratio=0x400)
    curves = typical_curves()
    raws = expose_set(natural_scene(16, 48, rng), frame, GLOBALS, rng, read_noise=2.0)
    result = run_frame(frame, GLOBALS, curves, *raws)
    wrong_cur = floatcheck.compare(frame, GLOBALS, curves, raws, None, dataclasses.replace(result, cur=result.cur + 4))
    wrong_out = floatcheck.compare(frame, GLOBALS, curves, raws, None,
                                   dataclasses.replace(result, out=result.out.astype(np.int64) + 80))
    assert wrong_cur.tone_failures > 0 and wrong_out.denoise_failures > 0


def test_steep_motion_curve():
    """Inverse sigma rounding moves n by 23 where the motion curve climbs a quarter of alpha per unit of n"""
    inverse = np.where(np.arange(33) % 2 == 0, 56, 55)
    inverse[3], inverse[4] = 55, 56
    motion = np.zeros(17, dtype=np.int64)
    motion[11:] = 64
    curves = Curves(weight=np.full(17, 256), ghost=np.full(17, 4095), tone=np.minimum(tone_inputs(), 4095),
                    sigma=np.full(33, 16), inv_sigma=inverse, motion=motion)
    frame = Frame(width=64, height=24, exposures=1, ref_enable=True)
    raw = np.full((24, 64), 451)
    ref = raw.copy()
    ref[4:11, 18:27] = 1872
    result = run_frame(frame, Globals(), curves, raw, ref=ref)
    assert result.motion[7, 22] == 2797 and result.alpha[7, 22] == 59
    assert result.listed[7, 22]
    check(frame, Globals(), curves, [raw], ref, "steep motion curve")
