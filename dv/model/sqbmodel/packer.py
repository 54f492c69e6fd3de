"""Firmware-side packing of networks, descriptors and preloaded maps.

Build(lanes=16, vec_bits=256, spad_depth=4096)
Layer(opcode, k, s, pool, cin, cout, src, dst, wt, thr, cand, last)
    Field values are packed as given (masked to their widths), so a test
    can build entries that the sequencer must reject.
BatchNorm(gamma, beta, mean, var, eps)  per-channel float32 parameters
Network(layers, weights, thresholds, base=0)
    layers[i] sits at table entry base + i.
    weights[i]: +1/-1 array, (cout, cin, k, k), or (cout, k, k) for
    CONV_PLANE8, or None.
    thresholds[i]: BatchNorm, or (threshold, flip) arrays, or for SCORE an
    integer bias array, or None.
Descriptor(frame_base, width, height, line_stride, table_start, scale,
           frame_start, cand_base); .pack() -> 32 bytes, .fault() -> code

pack_entry(layer) -> int                128-bit opcode entry
pack_table(network) -> list of 64 ints  unset entries are 0
table_writes(network) -> [(offset, value)]      register window writes
pack_layer_weights(build, layer, weights) -> bytes
pack_weights(network, build) -> bytes   image from WT_BASE (wt*32 per layer)
assign_weights(network, build, start=0) sets each layer's wt field
fold(batchnorm) -> (threshold, flip)
pack_thresholds(network) -> {index: 17-bit entry}
threshold_writes(network) -> [(offset, value)]
place_map(bits, bank, reader_k) -> {debug address: word}
place_frame(frame, line_stride, base_offset=0) -> bytes
"""

import dataclasses
import math

import numpy as np

from . import layout

# Opcodes
CONV_PLANE8 = 1
CONV_BIN = 2
SCORE = 3

# Opcode entry field positions
OPC_OPCODE_LSB = 0
OPC_K_LSB = 4
OPC_S_LSB = 7
OPC_POOL_LSB = 9
OPC_CIN_LSB = 11
OPC_COUT_LSB = 20
OPC_SRC_BIT = 29
OPC_DST_BIT = 30
OPC_WT_LSB = 32
OPC_THR_LSB = 52
OPC_CAND_BIT = 64
OPC_LAST_BIT = 65

OPC_ENTRIES = 64
THR_ENTRIES = 2048
WIN_OPC_BASE = 0x1000
WIN_THR_BASE = 0x2000
WT_UNIT = 32
DESC_BYTES = 32
CAND_BYTES = 64
MAX_WIDTH = 640
MAX_HEIGHT = 1023

# Descriptor faults
DESC_OK = 0
DESC_WIDTH = 1
DESC_HEIGHT = 2
DESC_TABLE_START = 3
DESC_CAND_ALIGN = 4

INT16_MIN = -(1 << 15)
INT16_MAX = (1 << 15) - 1

# A folded boundary this close to an integer is taken as that integer, so
# sums on it are listed as ties. Float32 batch norm can round either way that
# close to the boundary at sums of a few thousand.
SNAP = 2e-3


@dataclasses.dataclass(frozen=True)
class Build:
    lanes: int = 16
    vec_bits: int = 256
    spad_depth: int = 4096

    @property
    def vec_words(self):
        return self.vec_bits // 32

    @property
    def segments(self):
        return self.vec_bits // 32

    @property
    def wbuf_rows(self):
        return (16 * 256) // self.vec_bits

    @property
    def bank_words(self):
        return layout.SUB_BANKS * self.spad_depth


@dataclasses.dataclass
class Layer:
    opcode: int
    k: int
    s: int = 1
    pool: int = 0
    cin: int = 0
    cout: int = 32
    src: int = 0
    dst: int = 1
    wt: int = 0
    thr: int = 0
    cand: int = 0
    last: int = 0

    def replace(self, **changes):
        return dataclasses.replace(self, **changes)


@dataclasses.dataclass
class BatchNorm:
    gamma: np.ndarray
    beta: np.ndarray
    mean: np.ndarray
    var: np.ndarray
    eps: float = 1e-5


@dataclasses.dataclass
class Network:
    layers: list
    weights: list
    thresholds: list
    base: int = 0

    def entries(self):
        return {self.base + i: layer for i, layer in enumerate(self.layers)}


@dataclasses.dataclass
class Descriptor:
    frame_base: int = 0
    width: int = 16
    height: int = 16
    line_stride: int = 16
    table_start: int = 0
    scale: int = 0
    frame_start: int = 1
    cand_base: int = 0

    def words(self):
        return [
            self.frame_base & 0xFFFFFFFF,
            (self.width & 0xFFFF) | ((self.height & 0xFFFF) << 16),
            self.line_stride & 0xFFFFFFFF,
            (self.table_start & 0xFF) | ((self.scale & 0xFF) << 8) | ((self.frame_start & 1) << 16),
            self.cand_base & 0xFFFFFFFF,
            0,
            0,
            0,
        ]

    def pack(self):
        return b"".join(word.to_bytes(4, "little") for word in self.words())

    @classmethod
    def unpack(cls, raw):
        words = [int.from_bytes(raw[4 * i:4 * i + 4], "little") for i in range(8)]
        return cls(
            frame_base=words[0],
            width=words[1] & 0xFFFF,
            height=words[1] >> 16,
            line_stride=words[2],
            table_start=words[3] & 0xFF,
            scale=(words[3] >> 8) & 0xFF,
            frame_start=(words[3] >> 16) & 1,
            cand_base=words[4],
        )

    def fault(self):
        if not 1 <= self.width <= MAX_WIDTH:
            return DESC_WIDTH
        if not 1 <= self.height <= MAX_HEIGHT:
            return DESC_HEIGHT
        if self.table_start >= OPC_ENTRIES:
            return DESC_TABLE_START
        if self.cand_base % CAND_BYTES:
            return DESC_CAND_ALIGN
        return DESC_OK


# Opcode entries

def pack_entry(layer):
    value = (layer.opcode & 0xF) << OPC_OPCODE_LSB
    value |= (layer.k & 0x7) << OPC_K_LSB
    value |= (layer.s & 0x3) << OPC_S_LSB
    value |= (layer.pool & 0x3) << OPC_POOL_LSB
    value |= (layer.cin & 0x1FF) << OPC_CIN_LSB
    value |= (layer.cout & 0x1FF) << OPC_COUT_LSB
    value |= (layer.src & 1) << OPC_SRC_BIT
    value |= (layer.dst & 1) << OPC_DST_BIT
    value |= (layer.wt & 0xFFFFF) << OPC_WT_LSB
    value |= (layer.thr & 0xFFF) << OPC_THR_LSB
    value |= (layer.cand & 1) << OPC_CAND_BIT
    value |= (layer.last & 1) << OPC_LAST_BIT
    return value


def unpack_entry(value):
    return Layer(
        opcode=(value >> OPC_OPCODE_LSB) & 0xF,
        k=(value >> OPC_K_LSB) & 0x7,
        s=(value >> OPC_S_LSB) & 0x3,
        pool=(value >> OPC_POOL_LSB) & 0x3,
        cin=(value >> OPC_CIN_LSB) & 0x1FF,
        cout=(value >> OPC_COUT_LSB) & 0x1FF,
        src=(value >> OPC_SRC_BIT) & 1,
        dst=(value >> OPC_DST_BIT) & 1,
        wt=(value >> OPC_WT_LSB) & 0xFFFFF,
        thr=(value >> OPC_THR_LSB) & 0xFFF,
        cand=(value >> OPC_CAND_BIT) & 1,
        last=(value >> OPC_LAST_BIT) & 1,
    )


def pack_table(network):
    table = [0] * OPC_ENTRIES
    for index, layer in network.entries().items():
        table[index] = pack_entry(layer)
    return table


def table_writes(network):
    writes = []
    for index, layer in sorted(network.entries().items()):
        value = pack_entry(layer)
        for word in range(4):
            offset = WIN_OPC_BASE + 16 * index + 4 * word
            writes.append((offset, (value >> (32 * word)) & 0xFFFFFFFF))
    return writes


# Weights

def weight_chunks(build, layer):
    if layer.opcode == CONV_PLANE8:
        return 1
    window_words = layer.k * layer.k * (layer.cin // 32)
    return -(-window_words // build.vec_words)


def weight_groups(build, layer):
    return -(-layer.cout // build.lanes)


def weight_bytes(build, layer):
    rows = weight_groups(build, layer) * weight_chunks(build, layer)
    return rows * build.lanes * build.vec_bits // 8


def _lane_bits(build, layer, weights):
    """Per output channel, the bits of every chunk row in reduction order."""
    chunks = weight_chunks(build, layer)
    row_bits = chunks * build.vec_bits
    signs = np.asarray(weights)
    if layer.opcode == CONV_PLANE8:
        taps = signs.reshape(layer.cout, layer.k * layer.k) > 0
        segment = np.zeros((layer.cout, 32), dtype=np.uint8)
        segment[:, :layer.k * layer.k] = taps
        return np.tile(segment, (1, build.segments))

    # Flatten (dy, dx, channel), channel fastest
    flat = np.transpose(signs, (0, 2, 3, 1)).reshape(layer.cout, -1) > 0
    bits = np.zeros((layer.cout, row_bits), dtype=np.uint8)
    bits[:, :flat.shape[1]] = flat
    return bits


def pack_layer_weights(build, layer, weights):
    groups = weight_groups(build, layer)
    chunks = weight_chunks(build, layer)
    vec_bytes = build.vec_bits // 8
    bits = _lane_bits(build, layer, weights)

    # Pad unused lanes of the last group with zeros
    lanes = np.zeros((groups * build.lanes, chunks * build.vec_bits), dtype=np.uint8)
    lanes[:layer.cout] = bits
    packed = np.packbits(lanes, axis=1, bitorder="little")
    packed = packed.reshape(groups, build.lanes, chunks, vec_bytes)
    return np.transpose(packed, (0, 2, 1, 3)).tobytes()


def assign_weights(network, build, start=0):
    offset = start
    for i, layer in enumerate(network.layers):
        if network.weights[i] is None:
            continue
        layer.wt = offset
        offset += -(-weight_bytes(build, layer) // WT_UNIT)
    return offset


def pack_weights(network, build):
    image = bytearray()
    owner = []
    for i, layer in enumerate(network.layers):
        if network.weights[i] is None:
            continue
        blob = pack_layer_weights(build, layer, network.weights[i])
        start = layer.wt * WT_UNIT
        end = start + len(blob)
        for other_start, other_end, other in owner:
            if start < other_end and other_start < end:
                raise ValueError(f"weights of layers {other} and {i} overlap")
        owner.append((start, end, i))
        if len(image) < end:
            image.extend(bytes(end - len(image)))
        image[start:end] = blob
    return bytes(image)


# Thresholds

def fold(batchnorm):
    """Fold batch norm and sign into per-channel (threshold, flip)."""
    gamma = np.asarray(batchnorm.gamma, dtype=np.float32).astype(np.float64)
    beta = np.asarray(batchnorm.beta, dtype=np.float32).astype(np.float64)
    mean = np.asarray(batchnorm.mean, dtype=np.float32).astype(np.float64)
    var = np.asarray(batchnorm.var, dtype=np.float32).astype(np.float64)
    eps = float(np.float32(batchnorm.eps))
    sigma = np.sqrt(var + eps)

    thresholds = np.zeros(gamma.shape, dtype=np.int64)
    flips = np.zeros(gamma.shape, dtype=np.int64)
    for c in range(gamma.size):
        if gamma[c] == 0.0:
            thresholds[c] = INT16_MIN if beta[c] >= 0 else INT16_MAX
            continue
        boundary = mean[c] - beta[c] * sigma[c] / gamma[c]
        nearest = round(boundary)
        if abs(boundary - nearest) <= SNAP:
            boundary = float(nearest)
        if gamma[c] > 0:
            thresholds[c] = math.ceil(boundary)
        else:
            thresholds[c] = math.floor(boundary)
            flips[c] = 1
    return np.clip(thresholds, INT16_MIN, INT16_MAX), flips


def channel_thresholds(layer, thresholds):
    """(threshold, flip) arrays of one layer, bias as threshold for SCORE."""
    if thresholds is None:
        return None
    if isinstance(thresholds, BatchNorm):
        return fold(thresholds)
    if isinstance(thresholds, tuple):
        values, flips = thresholds
        return np.asarray(values, dtype=np.int64), np.asarray(flips, dtype=np.int64)
    values = np.asarray(thresholds, dtype=np.int64)
    return values, np.zeros_like(values)


def pack_thresholds(network):
    table = {}
    for i, layer in enumerate(network.layers):
        folded = channel_thresholds(layer, network.thresholds[i])
        if folded is None:
            continue
        values, flips = folded
        for c in range(len(values)):
            index = (layer.thr + c) % THR_ENTRIES
            table[index] = (int(values[c]) & 0xFFFF) | (int(flips[c]) << 16)
    return table


def threshold_writes(network):
    return [(WIN_THR_BASE + 4 * index, value)
            for index, value in sorted(pack_thresholds(network).items())]


# Preloaded maps and frames

def place_map(bits, bank, reader_k):
    return layout.pack_bits(np.asarray(bits), bank, reader_k)


def place_frame(frame, line_stride, base_offset=0):
    """Frame rows at base_offset + y*line_stride, gaps filled with zeros."""
    frame = np.asarray(frame, dtype=np.uint8)
    height, width = frame.shape
    image = bytearray(base_offset + (height - 1) * line_stride + width)
    for y in range(height):
        start = base_offset + y * line_stride
        image[start:start + width] = frame[y].tobytes()
    return bytes(image)
