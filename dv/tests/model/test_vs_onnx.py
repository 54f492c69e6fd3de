# Model against the unfolded graph in onnxruntime

import numpy as np
import pytest

from sqbmodel import gen, onnx_check, packer
from sqbmodel.model import EVT_DONE, decode_event, run_job
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, BatchNorm, Build, Descriptor, Layer

BUILDS = [Build(16, 256, 4096), Build(8, 256, 4096), Build(32, 256, 4096), Build(16, 128, 4096),
          Build(16, 256, 1024), Build(8, 128, 1024)]


def first_input(rng, network, width, height):
    first = network.layers[0]
    if first.opcode == CONV_PLANE8:
        return gen.random_frame(rng, height, width)
    return gen.random_bits(rng, first.cin, height, width)


def check(build, network, width, height, image, **job):
    desc = Descriptor(width=width, height=height, line_stride=width,
                      table_start=network.base)
    result = run_job(build, network, desc, image, **job)
    event = decode_event(result.event)
    assert event["type"] == EVT_DONE, event
    report = onnx_check.compare(build, network, desc, image, result)
    print(f"{len(result.layers)} layers, {report.sums} sums, {report.bits} bits, "
          f"{report.ties} ties ({report.tie_disagreements} settled differently)")
    assert report.layers == len(network.layers)
    return result, report


@pytest.mark.parametrize("k", [3, 5])
@pytest.mark.parametrize("stride", [1, 2])
@pytest.mark.parametrize("pool", [0, 2])
def test_plane_layer(rng, k, stride, pool):
    width, height = 23, 17
    network = gen.chain(rng, Build(), [Layer(CONV_PLANE8, k=k, s=stride, pool=pool, cout=64)],
                        tie_fraction=0.3)
    check(Build(), network, width, height, gen.random_frame(rng, height, width))


@pytest.mark.parametrize("stride", [1, 2])
@pytest.mark.parametrize("pool", [0, 2])
@pytest.mark.parametrize("k,cin", [(1, 32), (1, 256), (3, 32), (3, 96), (3, 256), (5, 32),
                                   (5, 64)])
def test_binary_layer(rng, k, stride, pool, cin):
    width, height = 13, 11
    template = Layer(CONV_BIN, k=k, s=stride, pool=pool, cin=cin, cout=64)
    network = gen.chain(rng, Build(), [template], tie_fraction=0.3)
    check(Build(), network, width, height, gen.random_bits(rng, cin, height, width))


@pytest.mark.parametrize("k", [1, 3])
@pytest.mark.parametrize("cin", [32, 256])
@pytest.mark.parametrize("cout", [1, 5, 16])
def test_score_layer(rng, k, cin, cout):
    width, height = 9, 7
    network = gen.chain(rng, Build(), [Layer(SCORE, k=k, cin=cin, cout=cout, cand=1)])
    result, _ = check(Build(), network, width, height, gen.random_bits(rng, cin, height, width))
    assert result.scores.shape == (cout, height, width)


def test_two_chunk_window_on_32_channels(rng):
    # 3x3 on 32 channels is nine words: the second chunk has one live word
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=3, cin=32, cout=32)])
    result, _ = check(Build(), network, 6, 5, gen.random_bits(rng, 32, 5, 6))
    assert np.abs(result.sums[0]).max() <= 288


def test_stride_two_on_odd_width(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=5, s=2, cin=64, cout=32),
                                       Layer(CONV_BIN, k=3, s=2, pool=2, cout=32)])
    result, _ = check(Build(), network, 15, 9, gen.random_bits(rng, 64, 9, 15))
    assert (result.layers[0].conv_w, result.layers[0].conv_h) == (8, 5)
    assert (result.layers[1].out_w, result.layers[1].out_h) == (2, 1)


@pytest.mark.parametrize("width,height", [(1, 1), (2, 3), (5, 1), (31, 2)])
def test_small_and_odd_frames(rng, width, height):
    network = gen.chain(rng, Build(), [Layer(CONV_PLANE8, k=5, s=1, cout=32),
                                       Layer(CONV_BIN, k=3, s=2, cout=32),
                                       Layer(SCORE, k=3, cout=3)])
    check(Build(), network, width, height, gen.random_frame(rng, height, width))


@pytest.mark.parametrize("build", BUILDS, ids=str)
def test_random_networks(rng, build):
    for trial in range(6):
        width = int(rng.integers(1, 48))
        height = int(rng.integers(1, 32))
        network = gen.random_network(rng, build, width, height, tie_fraction=0.2)
        kinds = [layer.opcode for layer in network.layers]
        print(f"trial {trial}: {width}x{height}, opcodes {kinds}")
        check(build, network, width, height, first_input(rng, network, width, height))


@pytest.mark.parametrize("build", BUILDS[:4], ids=str)
def test_reference_detector(rng, build):
    network = gen.reference_detector(rng, build, tie_fraction=0.1)
    width, height = 96, 54
    frame = gen.random_frame(rng, height, width)
    result, _ = check(build, network, width, height, frame, cand_thresh=-40)
    shapes = [(run.out_w, run.out_h) for run in result.layers]
    assert shapes == [(24, 13), (24, 13), (12, 6), (12, 6)]


def test_results_do_not_depend_on_the_build(rng):
    network = gen.random_network(rng, Build(), 21, 14, first=CONV_PLANE8, depth=3, score=True)
    frame = gen.random_frame(rng, 14, 21)
    desc = Descriptor(width=21, height=14)
    reference = run_job(Build(), network, desc, frame, cand_thresh=-100)
    for build in BUILDS[1:]:
        if network.layers[-1].cout > build.lanes:
            continue
        print(f"repacking for {build}")
        packer.assign_weights(network, build)
        other = run_job(build, network, desc, frame, cand_thresh=-100)
        for mine, theirs in zip(reference.layers, other.layers):
            assert np.array_equal(mine.sums, theirs.sums)
        assert reference.maps[-1] == other.maps[-1]


def direct_sum(bits, weights, k, stride, channel, oy, ox):
    """One output sum by a plain loop over the window."""
    cin, height, width = bits.shape
    pad = (k - 1) // 2
    total = 0
    for dy in range(k):
        for dx in range(k):
            iy, ix = stride * oy + dy - pad, stride * ox + dx - pad
            if 0 <= iy < height and 0 <= ix < width:
                for c in range(cin):
                    total += (2 * int(bits[c, iy, ix]) - 1) * int(weights[channel, c, dy, dx])
    return total


def test_negative_gamma_tie_gives_one(rng):
    width, height = 7, 6
    bits = gen.random_bits(rng, 32, height, width)
    weights = gen.random_signs(rng, (32, 32, 3, 3))
    target = direct_sum(bits, weights, 3, 1, 0, 0, 0)
    other = direct_sum(bits, weights, 3, 1, 1, 3, 3)

    # Channel 0 ties at a corner with flip, channel 1 ties inside without flip
    gamma = np.ones(32, np.float32)
    gamma[0] = -1.5
    mean = np.full(32, 1000.0, np.float32)
    mean[0], mean[1] = target, other
    bn = BatchNorm(gamma=gamma, beta=np.zeros(32, np.float32), mean=mean,
                   var=np.ones(32, np.float32))
    layer = Layer(CONV_BIN, k=3, cin=32, cout=32, src=1, dst=0, last=1)
    network = packer.Network([layer], [weights], [bn])
    result, report = check(Build(), network, width, height, bits)

    run = result.layers[0]
    assert run.bits[0, 0, 0] == 1 and run.bits[1, 3, 3] == 1
    ties = {(tie.channel, tie.y, tie.x): tie for tie in result.ties}
    assert ties[(0, 0, 0)].flip == 1 and ties[(0, 0, 0)].sum == target
    assert ties[(1, 3, 3)].flip == 0
    assert report.ties >= 2

    # Off the threshold the flip decides
    below = run.sums[0] < target
    assert np.all(run.bits[0][below] == 1) and np.all(run.bits[0][~below & (run.sums[0] != target)]
                                                      == 0)


def test_preloaded_map_from_bank_words(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=5, cin=64, cout=32),
                                       Layer(SCORE, k=1, cout=4)])
    bits = gen.random_bits(rng, 64, 8, 10)
    desc = Descriptor(width=10, height=8)
    words = packer.place_map(bits, network.layers[0].src, 5)
    from_words = run_job(Build(), network, desc, words)
    from_bits = run_job(Build(), network, desc, bits)
    assert from_words.maps == from_bits.maps
    onnx_check.compare(Build(), network, desc, words, from_words)


def test_check_catches_a_wrong_bit(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=3, cin=32, cout=32, pool=2)])
    bits = gen.random_bits(rng, 32, 6, 6)
    desc = Descriptor(width=6, height=6)
    result = run_job(Build(), network, desc, bits)

    # Flip one bit of the packed map
    address = min(result.maps[0])
    result.layers[0].map[address] ^= 1 << 31
    with pytest.raises(onnx_check.Mismatch):
        onnx_check.compare(Build(), network, desc, bits, result)


def test_check_catches_a_wrong_weight(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_PLANE8, k=3, cout=32)])
    frame = gen.random_frame(rng, 5, 9)
    desc = Descriptor(width=9, height=5)
    result = run_job(Build(), network, desc, frame)
    network.weights[0][3, 1, 1] *= -1
    with pytest.raises(onnx_check.Mismatch):
        onnx_check.compare(Build(), network, desc, frame, result)


def test_tie_settled_differently_is_tolerated(rng):
    # A tiny negative beta puts the boundary 1e-6 above an even integer: the
    # fold snaps it onto the integer and lists the sums there as ties, while
    # the graph computes a negative output for them
    width, height = 8, 8
    layers = [Layer(CONV_BIN, k=3, cin=32, cout=32), Layer(CONV_BIN, k=1, cout=32)]
    network = gen.chain(rng, Build(), layers)
    network.thresholds[0] = BatchNorm(
        gamma=np.ones(32, np.float32), beta=np.full(32, -1e-6, np.float32),
        mean=(2 * rng.integers(-3, 4, 32)).astype(np.float32), var=np.ones(32, np.float32))
    _, report = check(Build(), network, width, height, gen.random_bits(rng, 32, height, width))
    assert report.tie_disagreements > 0
    assert report.reruns == 1
