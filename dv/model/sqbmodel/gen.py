"""Random networks, frames and maps for tests.

random_frame(rng, height, width) -> uint8 luma
random_bits(rng, channels, height, width) -> 0/1 map
random_batchnorm(rng, sums_center, sums_spread, tie_fraction, even) -> BatchNorm
chain(rng, build, layers, tie_fraction=0.25, base=0, thr_start=0,
      wt_start=0, first_dst=0, bias_range=(-64, 64)) -> Network
    Completes Layer templates (opcode, k, s, pool, cout, cand) into a legal
    chain: banks alternate, cin follows cout, thresholds and weights are
    laid out one after another, the last layer is marked.
reference_detector(rng, build, tie_fraction=0.0, base=0) -> Network
    CONV_PLANE8 k5 s2 pool2 32, CONV_BIN k3 32->64,
    CONV_BIN k3 pool2 64->256, SCORE k1 256->5 (cand, last).
random_network(rng, build, width, height, first=None, depth=None) -> Network
    A chain of random legal layers whose maps fit the build's banks.
"""

import numpy as np

from . import layout
from .model import geometry, reject_reason
from .packer import CONV_BIN, CONV_PLANE8, SCORE, BatchNorm, Layer, Network, assign_weights


def random_frame(rng, height, width):
    return rng.integers(0, 256, size=(height, width), dtype=np.uint8)


def random_bits(rng, channels, height, width):
    return rng.integers(0, 2, size=(channels, height, width), dtype=np.uint8)


def random_signs(rng, shape):
    return (rng.integers(0, 2, size=shape, dtype=np.int8) * 2 - 1).astype(np.int8)


def random_batchnorm(rng, centers, spread, tie_fraction=0.25, even=True):
    """Batch norm whose folded boundaries sit near the expected sums.

    Tie channels get an integer boundary (beta 0, integer mean), so sums can
    land exactly on it. The other boundaries keep at least 0.2 from an
    integer, so float rounding in the unfolded graph cannot move a bit.
    """
    centers = np.asarray(centers, dtype=np.float64)
    channels = centers.size
    gamma = rng.uniform(0.5, 2.0, channels) * rng.choice([-1.0, 1.0], channels)
    gamma = gamma.astype(np.float32)
    var = rng.uniform(0.25, 4.0, channels).astype(np.float32)
    eps = 1e-5
    sigma = np.sqrt(var.astype(np.float64) + np.float64(np.float32(eps)))
    boundary = centers + rng.uniform(-spread, spread, channels)
    tie = rng.random(channels) < tie_fraction

    mean = np.zeros(channels, dtype=np.float32)
    beta = np.zeros(channels, dtype=np.float32)
    for c in range(channels):
        if tie[c]:
            step = 2 if even else 1
            mean[c] = np.float32(step * round(boundary[c] / step))
            continue
        target = np.floor(boundary[c]) + rng.uniform(0.2, 0.8)
        mean[c] = np.float32(target + rng.uniform(-3.0, 3.0))
        beta[c] = np.float32((float(mean[c]) - target) * float(gamma[c]) / sigma[c])
    return BatchNorm(gamma=gamma, beta=beta, mean=mean, var=var, eps=eps)


def _fill_weights(rng, layer):
    if layer.opcode == CONV_PLANE8:
        return random_signs(rng, (layer.cout, layer.k, layer.k))
    return random_signs(rng, (layer.cout, layer.cin, layer.k, layer.k))


def _fill_thresholds(rng, layer, weights, tie_fraction, bias_range):
    if layer.opcode == SCORE:
        return rng.integers(bias_range[0], bias_range[1] + 1, size=layer.cout)
    if layer.opcode == CONV_PLANE8:
        # Luma is uniform on 0..255, so a sum centres on 127.5 times the weight total
        centers = 127.5 * weights.reshape(layer.cout, -1).sum(axis=1)
        spread = 74.0 * layer.k
        return random_batchnorm(rng, centers, spread, tie_fraction, even=False)
    spread = np.sqrt(layer.k * layer.k * layer.cin)
    return random_batchnorm(rng, np.zeros(layer.cout), spread, tie_fraction, even=True)


def chain(rng, build, layers, tie_fraction=0.25, base=0, thr_start=0, wt_start=0, first_dst=0,
          bias_range=(-64, 64)):
    layers = [layer.replace() for layer in layers]
    weights = []
    thresholds = []
    thr = thr_start
    dst = first_dst
    for i, layer in enumerate(layers):
        layer.dst = dst
        layer.src = 0 if layer.opcode == CONV_PLANE8 else 1 - dst
        if i > 0:
            layer.cin = layers[i - 1].cout
        layer.thr = thr
        layer.last = int(i == len(layers) - 1)
        thr += layer.cout
        dst = 1 - dst
        weights.append(_fill_weights(rng, layer))
        thresholds.append(_fill_thresholds(rng, layer, weights[-1], tie_fraction, bias_range))
    network = Network(layers, weights, thresholds, base)
    assign_weights(network, build, wt_start)
    return network


def reference_detector(rng, build, tie_fraction=0.0, base=0):
    layers = [
        Layer(CONV_PLANE8, k=5, s=2, pool=2, cout=32),
        Layer(CONV_BIN, k=3, s=1, cout=64),
        Layer(CONV_BIN, k=3, s=1, pool=2, cout=256),
        Layer(SCORE, k=1, s=1, cout=5, cand=1),
    ]
    return chain(rng, build, layers, tie_fraction=tie_fraction, base=base)


def fits(build, network, width, height):
    """True when every layer of the network passes the sequencer checks."""
    previous = None
    for position, layer in enumerate(network.layers):
        index = network.base + position
        reader_k = 1 if layer.last else network.layers[position + 1].k
        conv_w, conv_h, out_w, out_h, per_pixel, row_pitch = geometry(layer, width, height,
                                                                      reader_k)
        if reject_reason(build, layer, position, index, previous, out_w, out_h, row_pitch):
            return False
        previous = layer
        width, height = out_w, out_h
    return True


def random_network(rng, build, width, height, first=None, depth=None, score=None,
                   tie_fraction=0.25, base=0, attempts=200):
    for _ in range(attempts):
        count = depth if depth is not None else int(rng.integers(1, 4))
        opcode = first if first is not None else int(rng.choice([CONV_PLANE8, CONV_BIN]))
        with_score = score if score is not None else bool(rng.integers(0, 2))
        templates = []
        for i in range(count):
            if i == count - 1 and with_score:
                cout = int(rng.integers(1, min(build.lanes, 16) + 1))
                templates.append(Layer(SCORE, k=int(rng.choice([1, 3])), cout=cout,
                                       cand=int(rng.integers(0, 2))))
                continue
            kind = opcode if i == 0 else CONV_BIN
            kernels = [3, 5] if kind == CONV_PLANE8 else [1, 3, 5]
            template = Layer(kind, k=int(rng.choice(kernels)), s=int(rng.choice([1, 2])),
                             pool=int(rng.choice([0, 2])), cout=32 * int(rng.integers(1, 9)))
            templates.append(template)

        # Pick an input width for a first binary layer
        if templates[0].opcode != CONV_PLANE8:
            templates[0].cin = 32 * int(rng.integers(1, 9))
        network = chain(rng, build, templates, tie_fraction=tie_fraction, base=base)
        if fits(build, network, width, height):
            return network
    raise RuntimeError("no legal network found for this frame size")


def map_words(bits, bank, reader_k):
    """Preloaded map placed for the first layer (reader_k is its kernel)."""
    return layout.pack_bits(bits, bank, reader_k)


__all__ = ["random_frame", "random_bits", "random_signs", "random_batchnorm", "chain",
           "reference_detector", "fits", "random_network", "map_words"]
