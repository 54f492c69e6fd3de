# Image quality of the model

import dataclasses

import numpy as np

from hdrmodel import Frame, Globals, expose, expose_set, hdr_ramp, natural_scene, run_frame, typical_curves
from hdrmodel import floatcheck

GLOBALS = Globals(black=(64, 60, 58, 66), sat_level=4000, dark_level=72, sigma_k=0x20)


def psnr(image, clean):
    error = np.mean((np.asarray(image, dtype=float) - clean) ** 2)
    return 10.0 * np.log10(4095.0 ** 2 / error)


def test_temporal_noise_gain():
    height, width = 48, 96
    curves = typical_curves(read_noise=3.0, electrons_per_code=2.0)
    radiance = natural_scene(height, width, np.random.default_rng(3), peak=2500.0, floor=60.0)
    frame = Frame(width=width, height=height, exposures=1)
    clean = run_frame(frame, GLOBALS, curves, expose(radiance, 0x100, GLOBALS.black)).cur

    rng = np.random.default_rng(11)
    reference = None
    for index in range(8):
        frame = Frame(width=width, height=height, exposures=1, ref_enable=index > 0, frame_id=index)
        raw = expose(radiance, 0x100, GLOBALS.black, 0, rng, read_noise=3.0, electrons_per_code=2.0)
        result = run_frame(frame, GLOBALS, curves, raw, ref=reference)
        reference = result.out
        noisy, filtered = psnr(result.cur, clean), psnr(result.out, clean)
        print(f"frame {index}: input {noisy:.2f} dB, output {filtered:.2f} dB, gain {filtered - noisy:.2f} dB")
    assert filtered - noisy >= 6.0


def test_linear_reconstruction_18_bits():
    frame = Frame(width=256, height=32, cfa=2, exposures=3, e1_ratio=0x1000, e2_ratio=0x8000)
    curves = typical_curves()
    radiance = hdr_ramp(frame.height, frame.width, low=2, high=1 << 19)
    assert np.log2(radiance.max() / radiance.min()) >= 18.0
    raws = expose_set(radiance, frame, GLOBALS)
    result = run_frame(frame, GLOBALS, curves, *raws)

    usable = np.zeros(radiance.shape, dtype=bool)
    for raw in raws:
        usable |= raw < GLOBALS.sat_level
    error = np.abs(result.linear - radiance) / radiance
    highlights = usable & (radiance > 62976)
    print(f"{np.count_nonzero(usable)} usable pixels, {np.count_nonzero(highlights)} beyond E1, "
          f"worst error {100 * error[usable].max():.3f} %, mean {100 * error[usable].mean():.4f} %")
    assert np.count_nonzero(highlights) > 0 and np.count_nonzero(~usable) > 0
    assert error[usable].max() <= 0.01


def test_list_fraction_deep_shadow():
    frame = Frame(width=256, height=32, cfa=2, exposures=3, e1_ratio=0x1000, e2_ratio=0x8000)
    curves = typical_curves()
    raws = expose_set(hdr_ramp(frame.height, frame.width, low=2, high=1 << 19), frame, GLOBALS)
    result = run_frame(frame, GLOBALS, curves, *raws)
    comparison = floatcheck.compare(frame, GLOBALS, curves, raws, None, result)
    print(f"{100 * comparison.listed_fraction:.2f} % listed, {comparison.tone_failures} tone failures")
    assert comparison.passed
    assert comparison.listed_fraction < 0.10


def test_motion_keeps_moving_object():
    rng = np.random.default_rng(21)
    height, width = 32, 64
    curves = typical_curves(read_noise=2.0, electrons_per_code=4.0)
    radiance = np.full((height, width), 200.0)
    moved = radiance.copy()
    radiance[8:24, 8:24] = 2500.0
    moved[8:24, 36:52] = 2500.0
    frame = Frame(width=width, height=height, exposures=1)
    previous = run_frame(frame, GLOBALS, curves, expose(radiance, 0x100, GLOBALS.black, 0, rng, 2.0)).out
    current = expose(moved, 0x100, GLOBALS.black, 0, rng, 2.0)
    result = run_frame(dataclasses.replace(frame, ref_enable=True), GLOBALS, curves, current, ref=previous)
    clean = run_frame(frame, GLOBALS, curves, expose(moved, 0x100, GLOBALS.black)).cur
    inside = np.zeros((height, width), dtype=bool)
    inside[10:22, 38:50] = True
    print(f"alpha in the moved object {result.alpha[inside].mean():.1f}, in the background "
          f"{result.alpha[:, 56:].mean():.1f}")
    assert np.all(result.alpha[inside] == 64)
    assert np.max(np.abs(result.out[inside].astype(float) - clean[inside])) < 64
