"""Transaction-level model of one job.

run_job(build, network, desc, image=None, frame_state=None, *, cand_thresh=0,
        index=0, read_error=None) -> Result

network     Network (packed here with the build) or Programmed(table,
            weights, thresholds) as firmware wrote them; the model only
            reads the packed forms.
desc        Descriptor
image       luma frame (height, width) uint8 for a CONV_PLANE8 first layer;
            for a CONV_BIN or SCORE first layer the preloaded map as bits
            (cin, height, width) or as {debug address: word}
frame_state FrameState before the job (default: no frame open)
cand_thresh CAND_THRESH, as a signed value or the raw 16-bit register
index       the job's ring index, copied into the event
read_error  AXI response of a failed descriptor read, or None

Result fields:
    layers      LayerResult per layer run (geometry, sums, bits, map)
    maps        {debug address: word} per layer run
    sums        pre-activation sums per layer run, (cout, conv_h, conv_w)
    scores      saturated SCORE outputs (cout, h, w), or None
    candidates  Candidate records written by this job
    event       32-bit event entry with valid set and wrap clear
    ties        Tie per pre-activation exactly on its threshold
    frame       FrameState after the job
    reject      (table index, reason) or None
    other_events  events the block may report instead: a bank-fit reject
                whose next entry is itself invalid may be reported as that
                entry's reject
    bank_image(initial=None)  words known to be in the banks after the job
"""

import dataclasses

import numpy as np

from . import layout
from .packer import (CAND_BYTES, CONV_BIN, CONV_PLANE8, INT16_MAX, INT16_MIN, OPC_ENTRIES, SCORE,
                     THR_ENTRIES, WT_UNIT, Network, pack_table, pack_thresholds, pack_weights,
                     unpack_entry)

# Event types
EVT_DONE = 0
EVT_JOB_ERROR = 1
EVT_ABORTED = 2
EVT_REJECTED = 3

# Job error sources
SRC_DESC_READ = 0
SRC_LUMA_READ = 1
SRC_WEIGHT_READ = 2
SRC_CAND_WRITE = 3
SRC_DESC_CHECK = 4
SRC_FRAME_CLOSED = 5

# Layer reject reasons, in the order they are checked
REJ_NONE = 0
REJ_OPCODE = 1
REJ_KERNEL = 2
REJ_STRIDE = 3
REJ_POOL = 4
REJ_CIN = 5
REJ_COUT = 6
REJ_WINDOW = 7
REJ_WBUF_ROWS = 8
REJ_PLANE_NOT_FIRST = 9
REJ_SCORE_NOT_LAST = 10
REJ_SRC_EQ_DST = 11
REJ_SRC_CHAIN = 12
REJ_CIN_CHAIN = 13
REJ_THR_RANGE = 14
REJ_NO_LAST = 15
REJ_EMPTY_MAP = 16
REJ_BANK_FIT = 17

CAND_CAP = 1024
MAX_WINDOW_BITS = 2304
MAX_SCORE_CHANNELS = 16
RING_ROWS = 32
EVT_VALID_BIT = 31
EVT_WRAP_BIT = 30


class ModelError(Exception):
    """The inputs do not define the result (missing weights, thresholds or map)."""


@dataclasses.dataclass
class Programmed:
    table: list
    weights: bytes
    thresholds: dict


def program(network, build):
    return Programmed(pack_table(network), pack_weights(network, build), pack_thresholds(network))


@dataclasses.dataclass(frozen=True)
class FrameState:
    open: bool = False
    count: int = 0
    trunc: bool = False
    base: int = 0

    def next_address(self):
        return self.base + CAND_BYTES * self.count


@dataclasses.dataclass
class Candidate:
    number: int
    address: int
    x: int
    y: int
    scale: int
    cout: int
    scores: list

    def words(self):
        words = [((self.y & 0xFFFF) << 16) | (self.x & 0xFFFF),
                 ((self.cout & 0xFF) << 8) | (self.scale & 0xFF)]
        padded = list(self.scores) + [0] * (MAX_SCORE_CHANNELS - len(self.scores))
        for i in range(MAX_SCORE_CHANNELS // 2):
            words.append((padded[2 * i] & 0xFFFF) | ((padded[2 * i + 1] & 0xFFFF) << 16))
        words.extend([0] * (CAND_BYTES // 4 - len(words)))
        return words

    def data(self):
        return b"".join(word.to_bytes(4, "little") for word in self.words())


@dataclasses.dataclass
class Tie:
    position: int
    index: int
    channel: int
    y: int
    x: int
    sum: int
    threshold: int
    flip: int


@dataclasses.dataclass
class LayerResult:
    position: int
    index: int
    layer: object
    in_w: int
    in_h: int
    conv_w: int
    conv_h: int
    out_w: int
    out_h: int
    words_per_pixel: int
    pitch: int
    reader_k: int
    sums: np.ndarray = None
    bits: np.ndarray = None
    pooled: np.ndarray = None
    scores: np.ndarray = None
    map: dict = None


@dataclasses.dataclass
class Result:
    layers: list
    candidates: list
    event: int
    ties: list
    frame: FrameState
    reject: tuple = None
    other_events: list = dataclasses.field(default_factory=list)

    @property
    def maps(self):
        return [layer.map for layer in self.layers]

    @property
    def sums(self):
        return [layer.sums for layer in self.layers]

    @property
    def scores(self):
        for layer in self.layers:
            if layer.scores is not None:
                return layer.scores
        return None

    def bank_image(self, initial=None):
        image = dict(initial or {})
        for run in self.layers:
            if run.layer.opcode == CONV_PLANE8:
                ring_bank = 1 - run.layer.dst
                for address in [a for a in image if (a >> layout.BANK_BIT) == ring_bank]:
                    del image[address]
            image.update(run.map)
        return image


# Event entries

def _entry(kind, index, payload):
    return (1 << EVT_VALID_BIT) | (kind << 28) | ((index & 0xFF) << 20) | (payload & 0xFFFFF)


def event_done(index, count, trunc):
    return _entry(EVT_DONE, index, (int(trunc) << 11) | count)


def event_error(index, source, resp=0, fault=0):
    return _entry(EVT_JOB_ERROR, index, (fault << 8) | (resp << 4) | source)


def event_aborted(index):
    return _entry(EVT_ABORTED, index, 0)


def event_rejected(index, entry, reason):
    return _entry(EVT_REJECTED, index, (reason << 8) | entry)


def decode_event(entry):
    fields = {
        "valid": (entry >> EVT_VALID_BIT) & 1,
        "wrap": (entry >> EVT_WRAP_BIT) & 1,
        "type": (entry >> 28) & 3,
        "index": (entry >> 20) & 0xFF,
    }
    if fields["type"] == EVT_DONE:
        fields.update(count=entry & 0x7FF, trunc=(entry >> 11) & 1)
    elif fields["type"] == EVT_JOB_ERROR:
        fields.update(source=entry & 0xF, resp=(entry >> 4) & 3, fault=(entry >> 8) & 0xF)
    elif fields["type"] == EVT_REJECTED:
        fields.update(entry=entry & 0x3F, reason=(entry >> 8) & 0x1F)
    return fields


# Layer geometry and checks

def ring_pitch(width):
    words = -(-width // 4)
    return words + ((4 - words) % 8)


def words_per_pixel(layer):
    if layer.opcode == SCORE:
        return -(-layer.cout // 2)
    return layer.cout // 32


def _valid_channels(count):
    return 32 <= count <= 256 and count % 32 == 0


def _chunks(build, layer):
    if layer.opcode == CONV_PLANE8:
        return 1
    return -(-(layer.k * layer.k * (layer.cin // 32)) // build.vec_words)


def geometry(layer, in_w, in_h, reader_k):
    stride = max(layer.s, 1)
    conv_w = -(-in_w // stride)
    conv_h = -(-in_h // stride)
    if layer.pool:
        out_w, out_h = conv_w // 2, conv_h // 2
    else:
        out_w, out_h = conv_w, conv_h
    per_pixel = words_per_pixel(layer)
    return conv_w, conv_h, out_w, out_h, per_pixel, layout.pitch(out_w, per_pixel, reader_k)


def reject_reason(build, layer, position, index, previous, out_w, out_h, row_pitch):
    kernels = {CONV_PLANE8: (3, 5), CONV_BIN: (1, 3, 5), SCORE: (1, 3)}
    op = layer.opcode
    plane = op == CONV_PLANE8
    if op not in kernels:
        return REJ_OPCODE
    if layer.k not in kernels[op]:
        return REJ_KERNEL
    if layer.s not in (1, 2) or (op == SCORE and layer.s != 1):
        return REJ_STRIDE
    if layer.pool not in (0, 2) or (op == SCORE and layer.pool != 0):
        return REJ_POOL
    if not plane and not _valid_channels(layer.cin):
        return REJ_CIN
    if op == SCORE:
        if not 1 <= layer.cout <= min(build.lanes, MAX_SCORE_CHANNELS):
            return REJ_COUT
    elif not _valid_channels(layer.cout):
        return REJ_COUT
    if not plane and layer.k * layer.k * layer.cin > MAX_WINDOW_BITS:
        return REJ_WINDOW
    if _chunks(build, layer) > build.wbuf_rows:
        return REJ_WBUF_ROWS
    if plane and position > 0:
        return REJ_PLANE_NOT_FIRST
    if op == SCORE and not layer.last:
        return REJ_SCORE_NOT_LAST
    if not plane and layer.src == layer.dst:
        return REJ_SRC_EQ_DST
    if position > 0 and layer.src != previous.dst:
        return REJ_SRC_CHAIN
    if position > 0 and layer.cin != previous.cout:
        return REJ_CIN_CHAIN
    if layer.thr + layer.cout > THR_ENTRIES:
        return REJ_THR_RANGE
    if index == OPC_ENTRIES - 1 and not layer.last:
        return REJ_NO_LAST
    if out_w == 0 or out_h == 0:
        return REJ_EMPTY_MAP
    if out_h * row_pitch > build.bank_words:
        return REJ_BANK_FIT
    return REJ_NONE


# Weights and thresholds as the hardware reads them

def _weight_rows(build, programmed, layer):
    groups = -(-layer.cout // build.lanes)
    chunks = _chunks(build, layer)
    vec_bytes = build.vec_bits // 8
    start = layer.wt * WT_UNIT
    size = groups * chunks * build.lanes * vec_bytes
    blob = programmed.weights[start:start + size]
    if len(blob) != size:
        raise ModelError(f"weights of entry wt={layer.wt:#x} run past the weight image")
    rows = np.frombuffer(blob, dtype=np.uint8).reshape(groups, chunks, build.lanes, vec_bytes)
    bits = np.unpackbits(rows, axis=3, bitorder="little")

    # Order lanes as output channels, chunk rows concatenated
    lanes = np.transpose(bits, (0, 2, 1, 3)).reshape(groups * build.lanes, chunks * build.vec_bits)
    return lanes[:layer.cout]


def binary_weights(build, programmed, layer):
    """+1/-1 weights (cout, cin, k, k) from the packed image."""
    lanes = _weight_rows(build, programmed, layer)
    window = lanes[:, :layer.k * layer.k * layer.cin].astype(np.int64) * 2 - 1
    return np.transpose(window.reshape(layer.cout, layer.k, layer.k, layer.cin), (0, 3, 1, 2))


def plane_weights(build, programmed, layer):
    """+1/-1 weights (segments, cout, k, k); segment i serves pixel i of a tile."""
    lanes = _weight_rows(build, programmed, layer)
    segments = lanes.reshape(layer.cout, build.segments, 32)[:, :, :layer.k * layer.k]
    signed = segments.astype(np.int64) * 2 - 1
    return np.transpose(signed, (1, 0, 2)).reshape(build.segments, layer.cout, layer.k, layer.k)


def _thresholds(programmed, layer):
    values = np.zeros(layer.cout, dtype=np.int64)
    flips = np.zeros(layer.cout, dtype=np.int64)
    for c in range(layer.cout):
        entry = programmed.thresholds.get((layer.thr + c) % THR_ENTRIES)
        if entry is None:
            raise ModelError(f"threshold entry {layer.thr + c} was never written")
        raw = entry & 0xFFFF
        values[c] = raw - 0x10000 if raw & 0x8000 else raw
        flips[c] = (entry >> 16) & 1
    return values, flips


# Arithmetic

def _conv(inputs, weights, k, stride):
    """Zero-padded convolution, inputs (cin, H, W), weights (cout, cin, k, k)."""
    channels, height, width = inputs.shape
    pad = (k - 1) // 2
    conv_h = -(-height // stride)
    conv_w = -(-width // stride)
    padded = np.pad(inputs.astype(np.float64), ((0, 0), (pad, pad), (pad, pad)))
    total = np.zeros((weights.shape[0], conv_h * conv_w), dtype=np.float64)

    # Multiply in float64, which is exact at these magnitudes and runs on BLAS
    for dy in range(k):
        for dx in range(k):
            rows = slice(dy, dy + stride * (conv_h - 1) + 1, stride)
            cols = slice(dx, dx + stride * (conv_w - 1) + 1, stride)
            patch = padded[:, rows, cols].reshape(channels, -1)
            total += weights[:, :, dy, dx].astype(np.float64) @ patch
    sums = total.astype(np.int64)
    assert np.array_equal(sums, total)
    return sums.reshape(-1, conv_h, conv_w)


def binary_sums(bits, weights, k, stride):
    signs = bits.astype(np.int64) * 2 - 1
    return _conv(signs, weights, k, stride)


def plane_sums(luma, segment_weights, k, stride):
    segments = segment_weights.shape[0]
    luma = luma.astype(np.int64)[None]
    if all(np.array_equal(segment_weights[0], w) for w in segment_weights[1:]):
        return _conv(luma, segment_weights[0][:, None], k, stride)

    # Segments disagree: pixel ox takes the weights of segment ox mod SEGS
    per_segment = [_conv(luma, w[:, None], k, stride) for w in segment_weights]
    sums = per_segment[0].copy()
    for ox in range(sums.shape[2]):
        sums[:, :, ox] = per_segment[ox % segments][:, :, ox]
    return sums


def threshold_bits(sums, values, flips):
    above = sums >= values[:, None, None]
    below = sums <= values[:, None, None]
    return np.where(flips[:, None, None] == 1, below, above).astype(np.uint8)


def pool2(bits):
    channels, height, width = bits.shape
    out_h, out_w = height // 2, width // 2
    trimmed = bits[:, :2 * out_h, :2 * out_w]
    return trimmed.reshape(channels, out_h, 2, out_w, 2).max(axis=(2, 4))


def sat16(values):
    return np.clip(values, INT16_MIN, INT16_MAX)


# Job

def _first_input(layer, desc, image):
    if image is None:
        raise ModelError("the first layer needs a frame or a preloaded map")
    if layer.opcode == CONV_PLANE8:
        frame = np.asarray(image)
        if frame.shape[0] < desc.height or frame.shape[1] < desc.width:
            raise ModelError("frame smaller than the descriptor")
        return frame[:desc.height, :desc.width].astype(np.int64)
    if isinstance(image, dict):
        try:
            return layout.unpack_bits(image, layer.src, layer.cin, desc.height, desc.width, layer.k)
        except KeyError as missing:
            raise ModelError(f"preloaded map has no word at {missing}") from None
    bits = np.asarray(image, dtype=np.uint8)
    if bits.shape != (layer.cin, desc.height, desc.width):
        raise ModelError(f"preloaded map shape {bits.shape} does not match the first layer")
    return bits


def _reader_k(table, index, layer):
    if layer.last or index + 1 >= OPC_ENTRIES:
        return 1
    return unpack_entry(table[index + 1]).k


def _next_reason(build, table, entry_index, layer, in_w, in_h):
    following = unpack_entry(table[entry_index + 1])
    reader_k = _reader_k(table, entry_index + 1, following)
    shape = geometry(following, in_w, in_h, reader_k)
    return reject_reason(build, following, 1, entry_index + 1, layer, *shape[2:4], shape[5])


def run_job(build, network, desc, image=None, frame_state=None, *, cand_thresh=0, index=0,
            read_error=None):
    programmed = program(network, build) if isinstance(network, Network) else network
    frame = frame_state or FrameState()
    cand_thresh = ((cand_thresh & 0xFFFF) ^ 0x8000) - 0x8000

    # Descriptor read error and descriptor checks
    if read_error is not None:
        event = event_error(index, SRC_DESC_READ, resp=read_error)
        return Result([], [], event, [], dataclasses.replace(frame, open=False))
    fault = desc.fault()
    if fault:
        closed = dataclasses.replace(frame, open=False) if desc.frame_start else frame
        return Result([], [], event_error(index, SRC_DESC_CHECK, fault=fault), [], closed)

    # Open or continue the frame
    if desc.frame_start:
        frame = FrameState(open=True, count=0, trunc=False, base=desc.cand_base)
    elif not frame.open:
        return Result([], [], event_error(index, SRC_FRAME_CLOSED), [], frame)
    start_frame = frame

    runs = []
    ties = []
    candidates = []
    previous = None
    current = None
    in_w, in_h = desc.width, desc.height
    entry_index = desc.table_start
    while True:
        layer = unpack_entry(programmed.table[entry_index])
        position = len(runs)
        reader_k = _reader_k(programmed.table, entry_index, layer)
        conv_w, conv_h, out_w, out_h, per_pixel, row_pitch = geometry(layer, in_w, in_h, reader_k)
        reason = reject_reason(build, layer, position, entry_index, previous, out_w, out_h,
                               row_pitch)
        if reason:
            event = event_rejected(index, entry_index, reason)
            result = Result(runs, [], event, ties, start_frame, (entry_index, reason))
            if reason == REJ_BANK_FIT and reader_k != 1:
                following = _next_reason(build, programmed.table, entry_index, layer, out_w, out_h)
                if following:
                    result.other_events.append(event_rejected(index, entry_index + 1, following))
            return result

        run = LayerResult(position, entry_index, layer, in_w, in_h, conv_w, conv_h, out_w, out_h,
                          per_pixel, row_pitch, reader_k)
        if position == 0:
            current = _first_input(layer, desc, image)

        # Pre-activation sums
        if layer.opcode == CONV_PLANE8:
            run.sums = plane_sums(current, plane_weights(build, programmed, layer), layer.k,
                                  layer.s)
        else:
            run.sums = binary_sums(current, binary_weights(build, programmed, layer), layer.k,
                                   layer.s)
        values, flips = _thresholds(programmed, layer)

        if layer.opcode == SCORE:
            run.scores = sat16(run.sums + values[:, None, None])
            run.map = layout.pack_scores(run.scores, layer.dst, reader_k)
            if layer.cand:
                frame = _emit(candidates, frame, run.scores, desc.scale, cand_thresh)
        else:
            # Threshold, list ties, pool and pack
            run.bits = threshold_bits(run.sums, values, flips)
            for c, y, x in zip(*np.nonzero(run.sums == values[:, None, None])):
                ties.append(Tie(position, entry_index, int(c), int(y), int(x),
                                int(run.sums[c, y, x]), int(values[c]), int(flips[c])))
            run.pooled = pool2(run.bits) if layer.pool else run.bits
            run.map = layout.pack_bits(run.pooled, layer.dst, reader_k)
            current = run.pooled
        runs.append(run)

        if layer.last:
            event = event_done(index, frame.count, frame.trunc)
            return Result(runs, candidates, event, ties, frame)
        previous = layer
        in_w, in_h = out_w, out_h
        entry_index += 1


def _emit(candidates, frame, scores, scale, cand_thresh):
    count, trunc = frame.count, frame.trunc
    channels = scores.shape[0]
    for y, x in zip(*np.nonzero(scores[0] > cand_thresh)):
        if count >= CAND_CAP:
            trunc = True
            continue
        cell = [int(v) for v in scores[:, y, x]]
        candidates.append(Candidate(count, frame.base + CAND_BYTES * count, int(x), int(y),
                                    scale, channels, cell))
        count += 1
    return dataclasses.replace(frame, count=count, trunc=trunc)
