# Frame placement, stimulus and checks against the model

from dataclasses import dataclass

import numpy as np

from hdrmodel import STATS_BYTES, Frame, Globals, expose_set, natural_scene, run_frame, typical_curves

from .regs import STATS_ALIGN

GUARD = 0xA5
BEAT = 16
REGION = 0x1000_0000
STREAMS = ("E0", "E1", "E2", "REF", "OUT")


@dataclass
class Placement:
    streams: dict
    stats: int
    rows: int
    row_bytes: int


@dataclass
class Job:
    frame: Frame
    globals_: Globals
    curves: object
    raws: list
    ref: np.ndarray = None
    place: Placement = None
    expected: object = None

    def used_streams(self):
        streams = ["E0", "E1", "E2"][:self.frame.exposures]
        if self.frame.ref_enable:
            streams.append("REF")
        return streams + ["OUT"]


class Allocator:
    """Hands out buffers with padded strides and bases off 4 KiB, so bursts split"""

    def __init__(self, rng, base=REGION):
        self.rng = rng
        self.next = base

    def take(self, size, align=BEAT):
        start = (self.next + align - 1) // align * align
        self.next = start + size + 0x200
        return start

    def buffer(self, width, height):
        row_bytes = 2 * width
        stride = (row_bytes + BEAT - 1) // BEAT * BEAT + BEAT * int(self.rng.integers(0, 3))
        skew = BEAT * int(self.rng.integers(0, 256))
        base = self.take(stride * height + skew + 0x1000, 0x1000) + skew
        return base, stride


def make_job(rng, width, height, exposures=1, cfa=0, ref_enable=False, frame_id=0, bank=0, curves=None,
             globals_=None, radiance=None, ref=None, noise=3.0, ratios=(0x600, 0x2400)):
    frame = Frame(width=width, height=height, cfa=cfa, exposures=exposures, ref_enable=ref_enable, bank=bank,
                  frame_id=frame_id, e1_ratio=ratios[0], e2_ratio=ratios[1])
    globals_ = globals_ or Globals(black=(64, 60, 58, 66), sat_level=4000, dark_level=72, sigma_k=0x20)
    curves = curves if curves is not None else typical_curves()
    if radiance is None:
        shortest = [0x100, *ratios][exposures - 1]
        peak = float(rng.uniform(0.5, 1.2)) * (globals_.sat_level - 100) * shortest / 0x100
        radiance = natural_scene(height, width, rng, peak=peak)
    raws = expose_set(radiance, frame, globals_, rng, read_noise=noise)
    if ref_enable and ref is None:
        ref = rng.integers(0, 4096, size=(height, width))
    return Job(frame=frame, globals_=globals_, curves=curves, raws=raws, ref=ref)


def predict(job):
    job.expected = run_frame(job.frame, job.globals_, job.curves, *job.raws, ref=job.ref)
    return job.expected


def pack_rows(image, stride, rng=None):
    """RAW16 rows at a stride, high nibble filled with noise the block must ignore"""
    height, width = image.shape
    words = np.asarray(image, dtype=np.uint16)
    if rng is not None:
        words = words | (rng.integers(0, 16, size=words.shape).astype(np.uint16) << 12)
    data = bytearray([GUARD]) * (stride * height)
    for row in range(height):
        data[row * stride:row * stride + 2 * width] = words[row].astype("<u2").tobytes()
    return bytes(data)


def place(bench, job, allocator, ref_buffer=None, rng=None):
    """Load a frame's inputs into memory and fill its output and record with the guard"""
    frame = job.frame
    streams = {}
    images = {"E0": job.raws[0], "E1": job.raws[1] if frame.exposures > 1 else None,
              "E2": job.raws[2] if frame.exposures > 2 else None}
    for name in ("E0", "E1", "E2"):
        if images[name] is None:
            streams[name] = (0, 0)
            continue
        base, stride = allocator.buffer(frame.width, frame.height)
        bench.dram.load(base, pack_rows(images[name], stride, rng))
        streams[name] = (base, stride)

    if frame.ref_enable and ref_buffer is not None:
        streams["REF"] = ref_buffer
    elif frame.ref_enable:
        base, stride = allocator.buffer(frame.width, frame.height)
        bench.dram.load(base, pack_rows(job.ref, stride, rng))
        streams["REF"] = (base, stride)
    else:
        streams["REF"] = (0, 0)

    base, stride = allocator.buffer(frame.width, frame.height)
    bench.dram.load(base - BEAT, bytes([GUARD]) * (stride * (frame.height + 1) + 2 * BEAT))
    streams["OUT"] = (base, stride)

    stats = allocator.take(STATS_ALIGN * 2, STATS_ALIGN)
    bench.dram.load(stats, bytes([GUARD]) * STATS_ALIGN * 2)
    job.place = Placement(streams=streams, stats=stats, rows=frame.height, row_bytes=2 * frame.width)
    return job.place


def read_output(bench, job):
    base, stride = job.place.streams["OUT"]
    height, width = job.frame.height, job.frame.width
    raw = bench.dram.fetch(base, stride * height)
    image = np.zeros((height, width), dtype=np.uint16)
    for row in range(height):
        image[row] = np.frombuffer(raw[row * stride:row * stride + 2 * width], dtype="<u2")
    return image


def describe(job):
    frame = job.frame
    return (f"frame {frame.frame_id} {frame.width}x{frame.height} cfa {frame.cfa} {frame.exposures} exposures "
            f"ref {int(frame.ref_enable)} ratios 0x{frame.e1_ratio:x} 0x{frame.e2_ratio:x}")


def pixel_case(job, x, y, seen):
    expected = job.expected
    raws = " ".join(f"e{index} {int(raw[y, x])}" for index, raw in enumerate(job.raws))
    return (f"({x}, {y}): expected {int(expected.out[y, x])} seen {int(seen)}; {raws}, linear "
            f"{int(expected.linear[y, x])}, cur {int(expected.cur[y, x])}, ref {int(expected.ref[y, x])}, "
            f"sf {int(expected.sf[y, x])} of {int(expected.count[y, x])} taps, alpha {int(expected.alpha[y, x])}")


def check_output(bench, job, limit=4):
    """Mismatches of the output rows, the bytes around them and the statistics record"""
    problems = []
    frame = job.frame
    base, stride = job.place.streams["OUT"]
    seen = read_output(bench, job)
    wrong = np.argwhere(seen != job.expected.out)
    if len(wrong):
        problems.append(f"{describe(job)}: {len(wrong)} of {seen.size} output pixels differ")
        for y, x in wrong[:limit]:
            problems.append("  " + pixel_case(job, x, y, seen[y, x]))

    # Bytes outside the rows
    raw = bench.dram.fetch(base - BEAT, stride * (frame.height + 1) + 2 * BEAT)
    touched = []
    if any(b != GUARD for b in raw[:BEAT]):
        touched.append("before row 0")
    for row in range(frame.height):
        start = BEAT + row * stride + 2 * frame.width
        end = BEAT + (row + 1) * stride
        if any(b != GUARD for b in raw[start:end]):
            touched.append(f"past row {row}")
    if any(b != GUARD for b in raw[BEAT + frame.height * stride:]):
        touched.append("after the last row")
    if touched:
        problems.append(f"{describe(job)}: bytes written outside the output rows: {', '.join(touched[:6])}")

    # Statistics record
    record = bench.dram.fetch(job.place.stats, STATS_ALIGN)
    expected_words = np.frombuffer(job.expected.stats, dtype="<u4")
    seen_words = np.frombuffer(record[:STATS_BYTES], dtype="<u4")
    names = [f"bin {i}" for i in range(64)] + ["frame id", "saturated", "dark", "pixels"]
    differ = [f"{names[i]} expected {int(expected_words[i])} seen {int(seen_words[i])}"
              for i in range(68) if expected_words[i] != seen_words[i]]
    if differ:
        problems.append(f"{describe(job)}: statistics record differs: {'; '.join(differ[:6])}")
    if any(b != GUARD for b in record[STATS_BYTES:]):
        problems.append(f"{describe(job)}: bytes written past the statistics record")
    return problems


def allowed_reads(jobs):
    """Byte ranges that the frames' used input streams may read, whole beats of each row"""
    ranges = []
    for job in jobs:
        row_span = (job.place.row_bytes + BEAT - 1) // BEAT * BEAT
        for name in job.used_streams():
            if name == "OUT":
                continue
            base, stride = job.place.streams[name]
            ranges += [(base + row * stride, base + row * stride + row_span) for row in range(job.frame.height)]
    return sorted(ranges)


def check_reads(bench, jobs):
    ranges = allowed_reads(jobs)
    starts = [low for low, _ in ranges]
    stray = []
    for burst in bench.dram.reads:
        end = burst.address + BEAT * burst.beats
        index = np.searchsorted(starts, burst.address, side="right") - 1
        if index < 0 or end > ranges[index][1]:
            stray.append(f"0x{burst.address:08x}+{burst.beats}")
    return [f"reads outside every used row: {', '.join(stray[:6])}"] if stray else []


def frame_of_burst(jobs, address, streams):
    for job in jobs:
        for name in streams:
            base, stride = job.place.streams.get(name, (0, 0))
            if stride and base <= address < base + stride * job.frame.height:
                return job
        if "STATS" in streams and job.place.stats <= address < job.place.stats + STATS_ALIGN:
            return job
    return None


def ordering(bench, jobs):
    """Per frame: cycle of its first read request and of its last write response"""
    first_read = {}
    for burst, cycle in zip(bench.dram.reads, bench.read_starts):
        job = frame_of_burst(jobs, burst.address, ("E0", "E1", "E2", "REF"))
        if job is not None and job.frame.frame_id not in first_read:
            first_read[job.frame.frame_id] = cycle
    last_write = {}
    for burst, cycle in zip(bench.dram.writes, bench.write_responses):
        job = frame_of_burst(jobs, burst.address, ("OUT", "STATS"))
        if job is not None:
            last_write[job.frame.frame_id] = cycle
    return first_read, last_write


def stream_range(job, stream, first_row=0, rows=None):
    """Byte range of some rows of a stream, for error injection"""
    if stream == "STATS":
        return job.place.stats, job.place.stats + STATS_BYTES
    base, stride = job.place.streams[stream]
    rows = job.frame.height - first_row if rows is None else rows
    return base + first_row * stride, base + (first_row + rows) * stride


def inject(bench, job, stream, resp, first_row=0, rows=1, count=-1):
    """Answer reads or writes of some rows of a stream with SLVERR (2) or DECERR (3)"""
    low, high = stream_range(job, stream, first_row, rows)
    writes = stream in ("OUT", "STATS")
    return bench.dram.inject(low, high, resp, reads=not writes, writes=writes, count=count)
