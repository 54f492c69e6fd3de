# Job rules of the model: scores, candidates, frames, rejections and events

import numpy as np
import pytest

from sqbmodel import gen, layout, model, packer
from sqbmodel.model import FrameState, decode_event, run_job
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, Build, Descriptor, Layer, Network


def score_network(rng, cin, cout, k=1, biases=None, cand=1):
    network = gen.chain(rng, Build(), [Layer(SCORE, k=k, cin=cin, cout=cout, cand=cand)])
    if biases is not None:
        network.thresholds[0] = np.asarray(biases)
    return network


def direct_score_sum(bits, weights, channel, y, x):
    """1x1 sum by a plain loop."""
    return sum((2 * int(bits[c, y, x]) - 1) * int(weights[channel, c, 0, 0])
               for c in range(bits.shape[0]))


# Events

def test_event_encodings_by_hand():
    print("event entries")
    assert model.event_done(5, 1024, True) == 0x80500C00
    assert model.event_done(0, 0, False) == 0x80000000
    assert model.event_error(7, model.SRC_WEIGHT_READ, resp=2) == 0x90700022
    assert model.event_error(1, model.SRC_DESC_CHECK, fault=3) == 0x90100304
    assert model.event_aborted(255) == 0xAFF00000
    assert model.event_rejected(3, 12, model.REJ_BANK_FIT) == 0xB030110C
    assert decode_event(0xB030110C) == {"valid": 1, "wrap": 0, "type": 3, "index": 3,
                                        "entry": 12, "reason": 17}


# SCORE

def test_score_saturates_both_ways(rng):
    cin, width, height = 256, 6, 5
    network = score_network(rng, cin, 4, biases=[32767, -32768, 0, 32000], cand=0)
    bits = gen.random_bits(rng, cin, height, width)
    bits[:, 0, 0] = (network.weights[0][0, :, 0, 0] > 0)
    bits[:, 0, 1] = (network.weights[0][1, :, 0, 0] < 0)
    result = run_job(Build(), network, Descriptor(width=width, height=height), bits)
    scores = result.scores

    print("checking every cell against plain sums")
    for y in range(height):
        for x in range(width):
            sums = [direct_score_sum(bits, network.weights[0], c, y, x) for c in range(4)]
            expected = [min(32767, sums[0] + 32767), max(-32768, sums[1] - 32768), sums[2],
                        min(32767, sums[3] + 32000)]
            assert scores[:, y, x].tolist() == expected

    # A matching cell saturates high, an opposite one low
    assert scores[0, 0, 0] == 32767
    assert scores[1, 0, 1] == -32768
    word = result.maps[0][0]
    assert word == (scores[0, 0, 0] & 0xFFFF) | ((int(scores[1, 0, 0]) & 0xFFFF) << 16)


def test_candidates_strictly_above_threshold(rng):
    cin, width, height = 32, 5, 4
    network = score_network(rng, cin, 3, biases=[0, 7, -7])
    bits = gen.random_bits(rng, cin, height, width)
    sums = np.array([[[direct_score_sum(bits, network.weights[0], c, y, x)
                       for x in range(width)] for y in range(height)] for c in range(3)])
    threshold = int(np.sort(sums[0].ravel())[10])
    desc = Descriptor(width=width, height=height, scale=9, cand_base=0x4000)
    result = run_job(Build(), network, desc, bits, cand_thresh=threshold)

    expected = [(x, y) for y in range(height) for x in range(width) if sums[0, y, x] > threshold]
    print(f"{len(expected)} cells above {threshold}")
    assert [(c.x, c.y) for c in result.candidates] == expected
    for n, record in enumerate(result.candidates):
        cell = sums[:, record.y, record.x]
        assert record.address == 0x4000 + 64 * n
        words = record.words()
        assert words[0] == (record.y << 16) | record.x
        assert words[1] == (3 << 8) | 9
        assert words[2] == (int(cell[0]) & 0xFFFF) | ((int(cell[1] + 7) & 0xFFFF) << 16)
        assert words[3] == int(cell[2] - 7) & 0xFFFF
        assert words[4:] == [0] * 12
        assert len(record.data()) == 64
    assert decode_event(result.event)["count"] == len(expected)


def test_candidate_cap_and_truncation(rng):
    width, height = 40, 30
    network = score_network(rng, 32, 2, biases=[32767, 0])
    bits = gen.random_bits(rng, 32, height, width)
    desc = Descriptor(width=width, height=height, scale=2, cand_base=0x10000)
    result = run_job(Build(), network, desc, bits, cand_thresh=0)

    print("the raw register value of -1 gives the same records")
    raw = run_job(Build(), network, desc, bits, cand_thresh=0xFFFF)
    assert [c.data() for c in raw.candidates] == [c.data() for c in
                                                  run_job(Build(), network, desc, bits,
                                                          cand_thresh=-1).candidates]

    print("1,200 cells above the threshold, 1,024 written")
    assert len(result.candidates) == 1024
    last = result.candidates[-1]
    assert (last.x, last.y, last.address) == (1023 % 40, 1023 // 40, 0x10000 + 64 * 1023)
    event = decode_event(result.event)
    assert (event["count"], event["trunc"]) == (1024, 1)
    assert result.frame == FrameState(open=True, count=1024, trunc=True, base=0x10000)


def test_frame_spans_jobs(rng):
    width, height = 30, 20
    network = score_network(rng, 32, 1, biases=[32767])
    bits = gen.random_bits(rng, 32, height, width)

    print("first scale opens the frame")
    first = run_job(Build(), network, Descriptor(width=width, height=height, cand_base=0x2000),
                    bits, cand_thresh=0, index=4)
    assert len(first.candidates) == 600
    assert decode_event(first.event) == {"valid": 1, "wrap": 0, "type": 0, "index": 4,
                                         "count": 600, "trunc": 0}

    print("second scale appends and hits the cap")
    second_desc = Descriptor(width=width, height=height, frame_start=0, cand_base=0x9000)
    second = run_job(Build(), network, second_desc, bits, first.frame, cand_thresh=0, index=5)
    assert len(second.candidates) == 424
    assert second.candidates[0].number == 600
    assert second.candidates[0].address == 0x2000 + 64 * 600
    assert (second.candidates[0].x, second.candidates[0].y) == (0, 0)
    assert decode_event(second.event)["count"] == 1024
    assert decode_event(second.event)["trunc"] == 1

    print("third job drops everything, next frame starts over")
    third = run_job(Build(), network, second_desc, bits, second.frame, cand_thresh=0)
    assert third.candidates == [] and decode_event(third.event)["count"] == 1024
    fourth = run_job(Build(), network, Descriptor(width=width, height=height, cand_base=0x40),
                     bits, third.frame, cand_thresh=0)
    assert fourth.candidates[0].address == 0x40
    assert decode_event(fourth.event)["trunc"] == 0


def test_frame_open_rules(rng):
    network = score_network(rng, 32, 1, biases=[32767])
    bits = gen.random_bits(rng, 32, 3, 3)
    open_frame = FrameState(open=True, count=17, trunc=False, base=0x100)
    appending = Descriptor(width=3, height=3, frame_start=0)

    print("no frame open")
    closed = run_job(Build(), network, appending, bits, FrameState(), index=2)
    assert closed.event == model.event_error(2, model.SRC_FRAME_CLOSED)
    assert closed.candidates == [] and not closed.frame.open

    print("a failing frame-start descriptor closes the frame")
    bad = Descriptor(width=3, height=3, frame_start=1, cand_base=0x20)
    result = run_job(Build(), network, bad, bits, open_frame, index=3)
    assert result.event == model.event_error(3, model.SRC_DESC_CHECK,
                                             fault=packer.DESC_CAND_ALIGN)
    assert not result.frame.open
    after = run_job(Build(), network, appending, bits, result.frame)
    assert decode_event(after.event)["source"] == model.SRC_FRAME_CLOSED

    print("a failing appending descriptor leaves it open")
    bad = Descriptor(width=700, height=3, frame_start=0)
    result = run_job(Build(), network, bad, bits, open_frame)
    assert decode_event(result.event)["fault"] == packer.DESC_WIDTH
    assert result.frame == open_frame

    print("a check failure is reported before a closed frame")
    result = run_job(Build(), network, bad, bits, FrameState())
    assert decode_event(result.event)["source"] == model.SRC_DESC_CHECK

    print("a descriptor read error closes the frame")
    result = run_job(Build(), network, appending, bits, open_frame, index=6, read_error=3)
    assert result.event == model.event_error(6, model.SRC_DESC_READ, resp=3)
    assert not result.frame.open


# Layer rejection

def valid_prefix(rng, templates, build=Build()):
    network = gen.chain(rng, build, templates)
    network.layers[-1].last = 0
    return network


def rejected(build, network, desc, image, frame=None):
    result = run_job(build, network, desc, image, frame)
    event = decode_event(result.event)
    assert event["type"] == model.EVT_REJECTED, event
    return result, event["entry"], event["reason"]


def first_layer_cases():
    bin_layer = dict(opcode=CONV_BIN, k=3, s=1, pool=0, cin=32, cout=32, src=1, dst=0, last=1)
    score = dict(opcode=SCORE, k=1, s=1, pool=0, cin=32, cout=4, src=1, dst=0, last=1)
    plane = dict(opcode=CONV_PLANE8, k=3, s=1, pool=0, cout=32, dst=0, last=1)
    cases = [
        (dict(bin_layer, opcode=0), model.REJ_OPCODE),
        (dict(bin_layer, opcode=4), model.REJ_OPCODE),
        (dict(plane, k=1), model.REJ_KERNEL),
        (dict(bin_layer, k=7), model.REJ_KERNEL),
        (dict(score, k=5), model.REJ_KERNEL),
        (dict(bin_layer, s=3), model.REJ_STRIDE),
        (dict(bin_layer, s=0), model.REJ_STRIDE),
        (dict(score, s=2), model.REJ_STRIDE),
        (dict(bin_layer, pool=1), model.REJ_POOL),
        (dict(score, pool=2), model.REJ_POOL),
        (dict(bin_layer, cin=48), model.REJ_CIN),
        (dict(bin_layer, cin=288), model.REJ_CIN),
        (dict(score, cin=0), model.REJ_CIN),
        (dict(bin_layer, cout=16), model.REJ_COUT),
        (dict(plane, cout=0), model.REJ_COUT),
        (dict(score, cout=0), model.REJ_COUT),
        (dict(score, cout=17), model.REJ_COUT),
        (dict(bin_layer, k=5, cin=96), model.REJ_WINDOW),
        (dict(score, k=3, cin=288), model.REJ_CIN),
        (dict(score, last=0), model.REJ_SCORE_NOT_LAST),
        (dict(bin_layer, src=0), model.REJ_SRC_EQ_DST),
        (dict(bin_layer, thr=2017), model.REJ_THR_RANGE),
        (dict(bin_layer, k=7, s=3, pool=1, cin=0), model.REJ_KERNEL),
        (dict(bin_layer, s=3, thr=2040, src=0), model.REJ_STRIDE),
    ]
    return cases


@pytest.mark.parametrize("fields,reason", first_layer_cases())
def test_first_layer_rejections(rng, fields, reason):
    layer = Layer(**fields)
    network = Network([layer], [None], [None], base=12)
    desc = Descriptor(width=8, height=8, table_start=12)
    result, entry, seen = rejected(Build(), network, desc, gen.random_bits(rng, 32, 8, 8))
    print(f"{fields} -> reason {seen}")
    assert (entry, seen) == (12, reason)
    assert result.layers == [] and result.candidates == []


def test_score_cout_limit_follows_lanes(rng):
    layer = Layer(SCORE, k=1, cin=32, cout=9, src=1, dst=0, last=1)
    network = Network([layer], [None], [None])
    desc = Descriptor(width=4, height=4)
    _, _, reason = rejected(Build(lanes=8), network, desc, gen.random_bits(rng, 32, 4, 4))
    assert reason == model.REJ_COUT


def test_threshold_range_edge(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=1, cin=32, cout=32)], thr_start=2016)
    result = run_job(Build(), network, Descriptor(width=4, height=4),
                     gen.random_bits(rng, 32, 4, 4))
    assert decode_event(result.event)["type"] == model.EVT_DONE


@pytest.mark.parametrize("second,reason", [
    (Layer(CONV_PLANE8, k=3, cout=32, dst=1, last=1), model.REJ_PLANE_NOT_FIRST),
    (Layer(CONV_BIN, k=3, cin=32, cout=32, src=1, dst=0, last=1), model.REJ_SRC_CHAIN),
    (Layer(CONV_BIN, k=3, cin=64, cout=32, src=0, dst=1, last=1), model.REJ_CIN_CHAIN),
    (Layer(SCORE, k=1, cin=256, cout=5, src=0, dst=1, last=1), model.REJ_CIN_CHAIN),
    (Layer(CONV_BIN, k=3, cin=32, cout=32, src=0, dst=1, last=0), model.REJ_NO_LAST),
])
def test_later_layer_rejections(rng, second, reason):
    first = Layer(CONV_PLANE8, k=5, s=2, cout=32)
    network = valid_prefix(rng, [first])
    network.base = 62
    network.layers.append(second)
    network.weights.append(None)
    network.thresholds.append(None)
    frame = gen.random_frame(rng, 12, 16)
    desc = Descriptor(width=16, height=12, table_start=62)
    result, entry, seen = rejected(Build(), network, desc, frame)
    print(f"second layer rejected with reason {seen}")
    assert (entry, seen) == (63, reason)

    # The first layer completed and wrote its map
    assert len(result.layers) == 1 and len(result.maps[0]) == 8 * 6


def test_empty_map(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=3, cin=32, cout=32, pool=2)])
    _, entry, reason = rejected(Build(), network, Descriptor(width=1, height=9),
                                gen.random_bits(rng, 32, 9, 1))
    assert (entry, reason) == (0, model.REJ_EMPTY_MAP)

    # A one-pixel map survives the first layer and empties the second
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=3, s=2, cin=32, cout=32),
                                       Layer(CONV_BIN, k=1, pool=2, cout=32)])
    result, entry, reason = rejected(Build(), network, Descriptor(width=2, height=2),
                                     gen.random_bits(rng, 32, 2, 2))
    assert (entry, reason) == (1, model.REJ_EMPTY_MAP)
    assert (result.layers[0].out_w, result.layers[0].out_h) == (1, 1)


def test_bank_fit_depends_on_the_next_kernel(rng):
    width, height = 160, 101
    bits = gen.random_bits(rng, 32, height, width)
    desc = Descriptor(width=width, height=height)

    print("64 channels read by a 1x1 layer: pitch 322 fits")
    network = gen.chain(rng, Build(), [Layer(CONV_BIN, k=1, cin=32, cout=64),
                                       Layer(CONV_BIN, k=1, s=2, cout=32)])
    result = run_job(Build(), network, desc, bits)
    assert decode_event(result.event)["type"] == model.EVT_DONE
    assert result.layers[0].pitch == 322

    print("read by a 3x3 layer: pitch 326 misses")
    network.layers[1].k = 3
    result, entry, reason = rejected(Build(), network, desc, bits)
    assert (entry, reason) == (0, model.REJ_BANK_FIT)
    assert result.other_events == []

    print("an invalid next entry may be reported instead")
    network.layers[1].opcode = 9
    result, entry, reason = rejected(Build(), network, desc, bits)
    assert (entry, reason) == (0, model.REJ_BANK_FIT)
    assert result.other_events == [model.event_rejected(0, 1, model.REJ_OPCODE)]


def test_bank_fit_at_quarter_depth(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_PLANE8, k=3, s=1, cout=64)])
    frame = gen.random_frame(rng, 70, 64)
    desc = Descriptor(width=64, height=70)
    # 70 rows of pitch 130 is 9,100 words, past 8,192 and inside 32,768
    _, entry, reason = rejected(Build(spad_depth=1024), network, desc, frame)
    assert (entry, reason) == (0, model.REJ_BANK_FIT)
    assert decode_event(run_job(Build(), network, desc, frame).event)["type"] == model.EVT_DONE


def test_rejection_restores_the_frame(rng):
    network = valid_prefix(rng, [Layer(CONV_BIN, k=1, cin=32, cout=32)])
    network.layers.append(Layer(SCORE, k=1, cin=32, cout=2, src=0, dst=0, cand=1, last=1))
    network.weights.append(None)
    network.thresholds.append(None)
    before = FrameState(open=True, count=40, trunc=False, base=0x800)
    desc = Descriptor(width=5, height=5, frame_start=0)
    result, entry, reason = rejected(Build(), network, desc, gen.random_bits(rng, 32, 5, 5),
                                     before)
    assert (entry, reason) == (1, model.REJ_SRC_EQ_DST)
    assert result.frame == before


# Bank contents after a job

def test_bank_image_after_plane_job(rng):
    network = gen.chain(rng, Build(), [Layer(CONV_PLANE8, k=3, cout=32),
                                       Layer(CONV_BIN, k=1, cout=64)])
    frame = gen.random_frame(rng, 6, 10)
    result = run_job(Build(), network, Descriptor(width=10, height=6), frame)
    stale = {0x8000 | 5: 1, 0x0000 | 4000: 2}
    image = result.bank_image(stale)

    # The ring bank loses its old words and then holds the second map
    assert image[4000] == 2
    assert (0x8000 | 5) in result.maps[1]
    assert image[0x8000 | 5] == result.maps[1][0x8000 | 5]
    assert set(image) == set(result.maps[0]) | set(result.maps[1]) | {4000}
    layer0 = layout.unpack_bits(result.maps[0], 0, 32, 6, 10, 1)
    assert np.array_equal(layer0, result.layers[0].pooled)
