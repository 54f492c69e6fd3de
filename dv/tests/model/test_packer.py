# Packer and layout tests

import numpy as np
import pytest

from sqbmodel import layout, packer
from sqbmodel.packer import CONV_BIN, CONV_PLANE8, SCORE, BatchNorm, Build, Descriptor, Layer

BUILDS = [Build(16, 256, 4096), Build(8, 256, 4096), Build(32, 256, 4096), Build(16, 128, 4096),
          Build(16, 256, 1024)]


def window_words(value):
    return [(value >> (32 * w)) & 0xFFFFFFFF for w in range(4)]


def test_entry_example_from_the_specification():
    print("packing the plane-mode example entry")
    layer = Layer(CONV_PLANE8, k=5, s=2, pool=2, cout=32, wt=0, thr=0, src=0, dst=0)
    assert window_words(packer.pack_entry(layer)) == [0x02000551, 0, 0, 0]


def test_entry_fields_by_hand():
    print("packing a binary and a score entry")
    binary = Layer(CONV_BIN, k=3, s=1, cin=32, cout=64, wt=0x0A00, thr=0x020, src=0, dst=1)
    # opcode 2, k 3 at [6:4], s 1 at [8:7], cin 32 at [19:11], cout 64 at [28:20], dst at [30]
    assert window_words(packer.pack_entry(binary)) == [0x440100B2, 0x02000A00, 0, 0]

    score = Layer(SCORE, k=1, cin=256, cout=5, wt=0x9000, thr=0x7FF, src=1, dst=0, cand=1, last=1)
    assert window_words(packer.pack_entry(score)) == [0x20580093, 0x7FF09000, 3, 0]


def test_entry_round_trip_keeps_raw_values():
    print("round trip of out-of-range field values")
    layer = Layer(7, k=7, s=3, pool=1, cin=511, cout=0, src=1, dst=1, wt=0xFFFFF, thr=0xFFF,
                  cand=1, last=0)
    assert packer.unpack_entry(packer.pack_entry(layer)) == layer


def test_table_writes_use_the_window():
    print("table window offsets")
    layers = [Layer(CONV_BIN, k=1, cin=32, cout=32), Layer(SCORE, k=1, cin=32, cout=2, last=1)]
    network = packer.Network(layers, [None, None], [None, None], base=5)
    writes = packer.table_writes(network)
    assert [offset for offset, _ in writes] == [0x1050, 0x1054, 0x1058, 0x105C,
                                                0x1060, 0x1064, 0x1068, 0x106C]
    assert writes[6][1] == 2  # last of entry 6 is entry bit 65


def test_descriptor_layout_and_faults():
    print("descriptor words and fault order")
    desc = Descriptor(frame_base=0x12345677, width=640, height=360, line_stride=704,
                      table_start=9, scale=3, frame_start=1, cand_base=0x8000)
    raw = desc.pack()
    assert len(raw) == 32
    words = [int.from_bytes(raw[4 * i:4 * i + 4], "little") for i in range(8)]
    assert words == [0x12345677, (360 << 16) | 640, 704, 0x10309, 0x8000, 0, 0, 0]
    assert Descriptor.unpack(raw) == desc
    assert desc.fault() == packer.DESC_OK

    assert Descriptor(width=0, height=0, table_start=64, cand_base=4).fault() == packer.DESC_WIDTH
    assert Descriptor(width=641).fault() == packer.DESC_WIDTH
    assert Descriptor(height=1024, table_start=64).fault() == packer.DESC_HEIGHT
    assert Descriptor(height=1023, table_start=64, cand_base=32).fault() == packer.DESC_TABLE_START
    assert Descriptor(cand_base=32).fault() == packer.DESC_CAND_ALIGN


def expected_weight_bit(build, layer, weights, group, row, lane, bit):
    """The weight bit at one position of the DRAM image, from the layout rule."""
    channel = group * build.lanes + lane
    if channel >= layer.cout:
        return 0
    if layer.opcode == CONV_PLANE8:
        tap = bit % 32
        if tap >= layer.k * layer.k:
            return 0
        return int(weights[channel, tap // layer.k, tap % layer.k] > 0)
    words_per_pixel = layer.cin // 32
    word = row * build.vec_words + bit // 32
    if word >= layer.k * layer.k * words_per_pixel:
        return 0
    tap, g = divmod(word, words_per_pixel)
    dy, dx = divmod(tap, layer.k)
    return int(weights[channel, 32 * g + bit % 32, dy, dx] > 0)


@pytest.mark.parametrize("build", BUILDS, ids=str)
@pytest.mark.parametrize("shape", [(CONV_BIN, 3, 32, 32), (CONV_BIN, 1, 64, 64),
                                   (CONV_BIN, 5, 64, 32), (SCORE, 3, 96, 5),
                                   (CONV_PLANE8, 5, 0, 64), (CONV_PLANE8, 3, 0, 32)])
def test_weight_image_bit_by_bit(rng, build, shape):
    opcode, k, cin, cout = shape
    layer = Layer(opcode, k=k, cin=cin, cout=cout)
    if opcode == CONV_PLANE8:
        weights = rng.choice([-1, 1], size=(cout, k, k))
    else:
        weights = rng.choice([-1, 1], size=(cout, cin, k, k))
    blob = packer.pack_layer_weights(build, layer, weights)

    groups = -(-cout // build.lanes)
    rows = 1 if opcode == CONV_PLANE8 else -(-(k * k * cin // 32) // build.vec_words)
    lane_bytes = build.vec_bits // 8
    print(f"checking {len(blob)} bytes: {groups} groups of {rows} rows")
    assert len(blob) == groups * rows * build.lanes * lane_bytes
    for group in range(groups):
        for row in range(rows):
            for lane in range(build.lanes):
                start = ((group * rows + row) * build.lanes + lane) * lane_bytes
                for bit in range(build.vec_bits):
                    seen = (blob[start + bit // 8] >> (bit % 8)) & 1
                    want = expected_weight_bit(build, layer, weights, group, row, lane, bit)
                    assert seen == want, (group, row, lane, bit)


def test_group_of_3x3x256_is_288_beats():
    print("size of a 3x3, 256-channel group")
    layer = Layer(CONV_BIN, k=3, cin=256, cout=16)
    assert packer.weight_bytes(Build(), layer) == 288 * 16


def test_weights_sit_at_their_offsets(rng):
    print("layer weights at wt*32 without overlap")
    build = Build()
    layers = [Layer(CONV_BIN, k=1, cin=32, cout=32), Layer(CONV_BIN, k=1, cin=32, cout=32)]
    weights = [rng.choice([-1, 1], size=(32, 32, 1, 1)) for _ in layers]
    network = packer.Network(layers, weights, [None, None])
    end = packer.assign_weights(network, build, start=4)
    assert layers[0].wt == 4 and layers[1].wt == 4 + 2 * 16 * 32 // 32 and end == 68
    image = packer.pack_weights(network, build)
    assert image[4 * 32:4 * 32 + 1024] == packer.pack_layer_weights(build, layers[0], weights[0])
    assert image[:128] == bytes(128)

    layers[1].wt = 10
    with pytest.raises(ValueError):
        packer.pack_weights(network, build)


def test_fold_signs_and_ties():
    print("folding batch norm into threshold and flip")
    bn = BatchNorm(gamma=np.array([1.0, -1.0, 2.0, -0.5, 0.0, 0.0], np.float32),
                   beta=np.array([0.0, 0.0, -1.0, 1.0, 0.5, -0.5], np.float32),
                   mean=np.array([6.0, 6.0, 0.3, 10.0, 0.0, 0.0], np.float32),
                   var=np.array([1.0, 1.0, 3.0, 0.25, 1.0, 1.0], np.float32), eps=0.0)
    values, flips = packer.fold(bn)
    # gamma 2, beta -1, sigma sqrt(3): sum >= 0.3 + sqrt(3)/2, so threshold 2
    # gamma -0.5, beta 1, sigma 0.5: sum <= 10 + 1, so threshold 11 with flip
    assert values.tolist() == [6, 6, 2, 11, -32768, 32767]
    assert flips.tolist() == [0, 1, 0, 1, 0, 0]


def test_fold_snaps_near_integer_boundaries():
    print("boundaries within rounding of an integer")
    bn = BatchNorm(gamma=np.array([1.0, 1.0, -1.0], np.float32),
                   beta=np.array([-0.001, -0.01, 0.001], np.float32),
                   mean=np.array([5.0, 5.0, 5.0], np.float32),
                   var=np.ones(3, np.float32), eps=0.0)
    values, flips = packer.fold(bn)
    assert values.tolist() == [5, 6, 5]
    assert flips.tolist() == [0, 0, 1]


def test_threshold_entries():
    print("threshold window values")
    layers = [Layer(CONV_BIN, k=1, cin=32, cout=32, thr=2040),
              Layer(SCORE, k=1, cin=32, cout=2, thr=100, last=1)]
    thresholds = [(np.arange(32) - 5, np.arange(32) % 2), np.array([-32768, 300])]
    network = packer.Network(layers, [None, None], thresholds)
    table = packer.pack_thresholds(network)
    assert table[2040] == 0xFFFB
    assert table[2041] == 0x1FFFC
    assert table[2047] == 0x10002
    assert table[(2040 + 31) % 2048] == 0x1001A
    assert table[100] == 0x8000 and table[101] == 300
    assert (0x2000 + 4 * 100, 0x8000) in packer.threshold_writes(network)


def test_pitch_examples():
    print("pitch rule on the bank-fit example")
    assert layout.pitch(160, 2, 1) == 322
    assert layout.pitch(160, 2, 3) == 326
    assert layout.pitch(160, 1, 3) == 163
    assert layout.pitch(80, 8, 1) == 640
    assert layout.pitch(80, 3, 1) == 243
    assert layout.pitch(7, 8, 5) == 56


def test_map_addresses_by_hand():
    print("bank addresses of single bits")
    bits = np.zeros((64, 3, 5), dtype=np.uint8)
    bits[33, 2, 4] = 1
    words = packer.place_map(bits, 1, 3)
    # G 2, pitch 14 (>= 10, 14 mod 8 = 6), linear 2*14 + 4*2 + 1 = 37: line 4, sub-bank 5
    assert words[0x8000 | 37] == 2
    assert sum(1 for value in words.values() if value) == 1
    assert len(words) == 30

    wide = np.zeros((256, 2, 3), dtype=np.uint8)
    wide[32 * 3 + 7, 1, 2] = 1
    words = packer.place_map(wide, 0, 1)
    # G 8, pitch 24, linear 24 + 16 + 3 = 43, line 5, sub-bank (43 + 2) mod 8 = 5
    assert words[45] == 1 << 7
    assert sum(1 for value in words.values() if value) == 1


def test_score_words_by_hand():
    print("score packing two per word")
    scores = np.array([[[-1]], [[2]], [[-32768]], [[32767]], [[5]]])
    words = layout.pack_scores(scores, 0, 1)
    assert words == {0: 0x0002FFFF, 1: 0x7FFF8000, 2: 0x00000005}
    assert np.array_equal(layout.unpack_scores(words, 0, 5, 1, 1, 1), scores)


def test_map_round_trip(rng):
    print("map placement round trip")
    for channels, height, width, reader_k in [(32, 5, 7, 3), (96, 4, 3, 5), (256, 3, 9, 1)]:
        bits = rng.integers(0, 2, size=(channels, height, width), dtype=np.uint8)
        words = packer.place_map(bits, 1, reader_k)
        assert len(words) == channels // 32 * height * width
        assert np.array_equal(layout.unpack_bits(words, 1, channels, height, width, reader_k),
                              bits)


def test_frame_placement():
    print("luma rows at the line stride")
    frame = np.arange(12, dtype=np.uint8).reshape(3, 4)
    image = packer.place_frame(frame, 8, base_offset=3)
    assert image[3:7] == bytes([0, 1, 2, 3])
    assert image[11:15] == bytes([4, 5, 6, 7])
    assert image[19:23] == bytes([8, 9, 10, 11])
    assert len(image) == 23
