# Frames in memory, expected results and checks against the model

import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

from encmodel import IDR, P_FRAME, FrameRegisters, encode_frame, pack_side, write_pps, write_sps

from .regs import H

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from h264_decode import DecodeError, decode  # noqa: E402

GUARD = 0xA5
BEAT = 16
ALIGN = H.ADDR_ALIGN
REGION = 0x1000_0000


def mb_columns(width):
    return H.MB_COLUMNS(width)


def mb_rows(height):
    return H.MB_ROWS(height)


@dataclass
class Planes:
    """An NV12 frame in memory: luma and chroma bases and the shared stride"""
    luma: int
    chroma: int
    stride: int

    def span(self, rows):
        return ((self.luma, self.luma + self.stride * rows), (self.chroma, self.chroma + self.stride * (rows // 2)))


@dataclass
class Job:
    regs: FrameRegisters
    frame_id: int
    planes: tuple
    side: np.ndarray = None
    ref: object = None
    src: Planes = None
    rec: Planes = None
    ref_planes: Planes = None
    side_base: int = 0
    out_base: int = 0
    out_size: int = 0
    expected: object = None
    done: dict = field(default_factory=dict)

    @property
    def width(self):
        return self.regs.width

    @property
    def height(self):
        return self.regs.height

    @property
    def count(self):
        return mb_columns(self.width) * mb_rows(self.height)

    @property
    def p_frame(self):
        return self.regs.frame_type == P_FRAME


def describe(job):
    kind = {0: "IDR", 1: "I", 2: "P"}.get(job.regs.frame_type, "?")
    return f"frame {job.frame_id} ({kind} {job.width}x{job.height} QP {job.regs.qp})"


class Allocator:
    """Buffers at 64-byte bases off 4 KiB boundaries, with padded strides, so that bursts split"""

    def __init__(self, rng, base=REGION):
        self.rng = rng
        self.next = base

    def take(self, size, align=ALIGN, skew=True):
        start = (self.next + 0xFFF) // 0x1000 * 0x1000
        if skew:
            start += ALIGN * int(self.rng.integers(0, 0x1000 // ALIGN))
        start = (start + align - 1) // align * align
        self.next = start + size + 0x400
        return start

    def planes(self, width, height, padding=None):
        rows = 16 * mb_rows(height)
        if padding is None:
            padding = int(self.rng.integers(0, 3))
        stride = (width + ALIGN - 1) // ALIGN * ALIGN + ALIGN * padding
        luma = self.take(stride * rows)
        chroma = self.take(stride * rows // 2)
        return Planes(luma, chroma, stride)


def make_job(regs, planes, frame_id, side=None, ref=None):
    """A frame with its registers; ref is the job whose reconstruction a P frame predicts from"""
    return Job(regs=regs, frame_id=frame_id, planes=planes, side=side, ref=ref)


def predict(job):
    """Run the model; a P frame takes its reference job's modelled reconstruction or given planes"""
    ref = None
    if job.p_frame:
        ref = (job.ref.expected.rec_y, job.ref.expected.rec_uv) if isinstance(job.ref, Job) else job.ref
    job.expected = encode_frame(job.planes[0], job.planes[1], job.regs, side=job.side, ref=ref)
    return job.expected


def place(bench, job, allocator, out_size=None, rec=None, ref_planes=None):
    """Give a frame its buffers, load its source and side records, and fill REC and OUT with guard bytes"""
    dram = bench.dram
    width, height = job.width, job.height
    luma, chroma = job.planes
    job.src = allocator.planes(width, height)
    for row in range(height):
        dram.load(job.src.luma + row * job.src.stride, luma[row])
    for row in range(height // 2):
        dram.load(job.src.chroma + row * job.src.stride, chroma[row])
    job.rec = rec or allocator.planes(width, height)
    for low, high in job.rec.span(16 * mb_rows(height)):
        dram.load(low, bytes([GUARD]) * (high - low))
    if job.p_frame:
        job.ref_planes = ref_planes or (job.ref.rec if isinstance(job.ref, Job) else None)
        assert job.ref_planes is not None, f"{describe(job)} has no reference planes"
    if job.regs.side_enable:
        data = pack_side(job.side)
        job.side_base = allocator.take(len(data))
        dram.load(job.side_base, data)
    if job.expected is None:
        predict(job)
    job.out_size = out_size if out_size is not None else max(H.MIN_OUT_SIZE, len(job.expected.stream) + 1024)
    job.out_base = allocator.take(job.out_size + 256)
    dram.load(job.out_base, bytes([GUARD]) * (job.out_size + 256))
    return job


def load_reference(bench, job, allocator):
    """Write the reference planes of a P frame whose reference is given as sample arrays"""
    ref_y, ref_uv = job.ref
    job.ref_planes = allocator.planes(job.width, job.height)
    for row in range(ref_y.shape[0]):
        bench.dram.load(job.ref_planes.luma + row * job.ref_planes.stride, ref_y[row])
    for row in range(ref_uv.shape[0]):
        bench.dram.load(job.ref_planes.chroma + row * job.ref_planes.stride, ref_uv[row])


def frame_registers(job):
    """Register values that push a frame, by header name"""
    regs = job.regs
    values = {
        "FRAME_TYPE": regs.frame_type,
        "FRAME_QP": H.FRAME_QP_VALUE(regs.qp, regs.chroma_qp_offset),
        "FRAME_NUM": H.FRAME_NUM_VALUE(regs.frame_num, regs.log2_max_frame_num),
        "FRAME_IDR": H.FRAME_IDR_VALUE(regs.idr_pic_id, regs.pps_id),
        "FRAME_SLICE": regs.slice_rows,
        "FRAME_MODES": H.FRAME_MODES_VALUE(regs.mode_enable, regs.intra_penalty),
        "FRAME_WIDTH": regs.width,
        "FRAME_HEIGHT": regs.height,
        "FRAME_ID": job.frame_id,
        "SRC_LUMA": job.src.luma, "SRC_CHROMA": job.src.chroma, "SRC_STRIDE": job.src.stride,
        "REC_LUMA": job.rec.luma, "REC_CHROMA": job.rec.chroma, "REC_STRIDE": job.rec.stride,
        "SIDE_BASE": job.side_base,
        "SIDE_CTRL": H.SIDE_ENABLE if regs.side_enable else 0,
        "OUT_BASE": job.out_base,
        "OUT_SIZE": job.out_size,
    }
    if job.ref_planes is not None:
        values.update({"REF_LUMA": job.ref_planes.luma, "REF_CHROMA": job.ref_planes.chroma,
                       "REF_STRIDE": job.ref_planes.stride})
    return values


def with_regs(regs, **changes):
    return replace(regs, **changes)


# Read-back

def read_stream(bench, job, length):
    return bench.dram.fetch(job.out_base, length)


def read_rec(bench, job):
    rows = 16 * mb_rows(job.height)
    luma = np.array([np.frombuffer(bench.dram.fetch(job.rec.luma + row * job.rec.stride, job.width), np.uint8)
                     for row in range(rows)])
    chroma = np.array([np.frombuffer(bench.dram.fetch(job.rec.chroma + row * job.rec.stride, job.width), np.uint8)
                       for row in range(rows // 2)])
    return luma, chroma


def first_difference(a, b):
    rows, cols = np.nonzero(a != b)
    return f"row {int(rows[0])} column {int(cols[0])}: {int(a[rows[0], cols[0]])}, model {int(b[rows[0], cols[0]])}"


def first_byte_difference(seen, expected):
    for index, (a, b) in enumerate(zip(seen, expected)):
        if a != b:
            return f"byte {index}: 0x{a:02x}, model 0x{b:02x}"
    return f"lengths {len(seen)} and model {len(expected)}"


def check_record(job):
    """Done record of a completed frame against the model"""
    problems = []
    expected = job.expected.done
    done = job.done
    if not done:
        return [f"{describe(job)}: no done record was read"]
    wanted = {"DONE_BYTES": expected.bytes, "DONE_SKIP": expected.skip, "DONE_INTER": expected.inter,
              "DONE_I16": expected.i16, "DONE_I4": expected.i4, "DONE_PCM": expected.pcm, "DONE_COST": expected.cost}
    for name, value in wanted.items():
        if done[name] != value:
            problems.append(f"{describe(job)}: {name} {done[name]}, model {value}")
    if H.DONE_FRAME_ID(done["DONE_STATUS"]) != job.frame_id & 0xFFFF:
        problems.append(f"{describe(job)}: DONE_STATUS names frame {H.DONE_FRAME_ID(done['DONE_STATUS'])}")
    return problems


def check_frame(bench, job, record=True):
    """Stream bytes, REC planes and done record of a completed frame against the model"""
    problems = check_record(job) if record else []
    expected = job.expected
    stream = read_stream(bench, job, len(expected.stream))
    if stream != expected.stream:
        problems.append(f"{describe(job)}: stream differs at {first_byte_difference(stream, expected.stream)}")
    luma, chroma = read_rec(bench, job)
    if not np.array_equal(luma, expected.rec_y):
        problems.append(f"{describe(job)}: REC luma differs at {first_difference(luma, expected.rec_y)}")
    if not np.array_equal(chroma, expected.rec_uv):
        problems.append(f"{describe(job)}: REC chroma differs at {first_difference(chroma, expected.rec_uv)}")
    return problems


def check_writes(bench, jobs, overflowed=()):
    """Every write lands in a frame's REC planes or stream, and every REC byte is written exactly once"""
    problems = []
    counts = {}
    allowed = []
    for job in jobs:
        rows = 16 * mb_rows(job.height)
        for plane, plane_rows in ((job.rec.luma, rows), (job.rec.chroma, rows // 2)):
            allowed.append((plane, plane_rows, job.rec.stride, job.width))
        length = job.out_size if job in overflowed else job.done.get("DONE_BYTES", len(job.expected.stream))
        allowed.append((job.out_base, 1, length, length))
    for burst in bench.dram.writes:
        for beat, strobes in enumerate(burst.strobes):
            address = burst.address + BEAT * beat
            for lane in range(BEAT):
                if strobes >> lane & 1:
                    byte = address + lane
                    counts[byte] = counts.get(byte, 0) + 1
                    if not any(base <= byte < base + rows * stride and (byte - base) % stride < width
                               for base, rows, stride, width in allowed):
                        problems.append(f"write at 0x{byte:08x} lies outside every REC plane and stream")
                        return problems
    for job in jobs:
        if job in overflowed:
            continue
        rows = 16 * mb_rows(job.height)
        for plane, plane_rows in ((job.rec.luma, rows), (job.rec.chroma, rows // 2)):
            for row in range(plane_rows):
                start = plane + row * job.rec.stride
                written = [counts.get(start + column, 0) for column in range(job.width)]
                if any(count != 1 for count in written):
                    column = next(c for c, count in enumerate(written) if count != 1)
                    problems.append(f"{describe(job)}: REC byte at 0x{start + column:08x} written "
                                    f"{written[column]} times")
                    return problems
    return problems


def allowed_reads(job):
    """Byte ranges, by row, that a frame may read"""
    ranges = []
    rows = 16 * mb_rows(job.height)
    for base, count in ((job.src.luma, job.height), (job.src.chroma, job.height // 2)):
        ranges.append((base, count, job.src.stride, job.width))
    if job.p_frame:
        for base, count in ((job.ref_planes.luma, rows), (job.ref_planes.chroma, rows // 2)):
            ranges.append((base, count, job.ref_planes.stride, job.width))
    if job.regs.side_enable:
        length = (H.SIDE_RECORD_BYTES * job.count + BEAT - 1) // BEAT * BEAT
        ranges.append((job.side_base, 1, length, length))
    return ranges


def check_reads(bench, jobs):
    """Every read beat lies in a plane row or side record range that some frame uses"""
    allowed = [r for job in jobs for r in allowed_reads(job)]
    for burst in bench.dram.reads:
        for beat in range(burst.beats):
            address = burst.address + BEAT * beat
            if not any(base <= address < base + rows * stride and (address - base) % stride < width
                       for base, rows, stride, width in allowed):
                return [f"read beat at 0x{address:08x} lies outside every used plane and side range"]
    return []


def parameter_sets(regs):
    return write_sps(regs.width, regs.height, regs.log2_max_frame_num) + write_pps(regs.pps_id, regs.chroma_qp_offset)


def check_decoded(bench, jobs):
    """Decode the streams that the block wrote, from an IDR frame on, and compare with the model"""
    assert jobs[0].regs.frame_type == IDR, "a decoded sequence must start with an IDR frame"
    units = []
    previous = None
    for job in jobs:
        stream = read_stream(bench, job, job.done["DONE_BYTES"])
        fields = (job.width, job.height, job.regs.log2_max_frame_num, job.regs.pps_id, job.regs.chroma_qp_offset)
        if fields != previous:
            stream = parameter_sets(job.regs) + stream
            previous = fields
        units.append(stream)
    try:
        decoded = decode(units)
    except DecodeError as error:
        return [f"decoder: {error}"]
    if len(decoded) != len(jobs):
        return [f"decoder returned {len(decoded)} of {len(jobs)} frames"]
    problems = []
    for job, (luma, chroma) in zip(jobs, decoded):
        if not np.array_equal(luma, job.expected.rec_y):
            problems.append(f"{describe(job)}: decoded luma differs at {first_difference(luma, job.expected.rec_y)}")
        elif not np.array_equal(chroma, job.expected.rec_uv):
            problems.append(f"{describe(job)}: decoded chroma differs at "
                            f"{first_difference(chroma, job.expected.rec_uv)}")
    return problems


class OutsidePlanes:
    """Error rule for the memory model: a burst with any beat outside the frames' used bytes fails"""

    def __init__(self, jobs, resp):
        self.reads = True
        self.writes = True
        self.resp = resp
        self.remaining = -1
        self.hits = 0
        self.ranges = [r for job in jobs for r in allowed_reads(job)]
        for job in jobs:
            rows = 16 * mb_rows(job.height)
            self.ranges += [(job.rec.luma, rows, job.rec.stride, job.width),
                            (job.rec.chroma, rows // 2, job.rec.stride, job.width),
                            (job.out_base, 1, job.out_size, job.out_size)]

    def inside(self, address):
        return any(base <= address < base + rows * stride and (address - base) % stride < width
                   for base, rows, stride, width in self.ranges)

    def covers(self, address, length):
        return not all(self.inside(address + offset) for offset in range(0, length, BEAT))
