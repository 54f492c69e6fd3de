"""Stream writer tests against the slice writer of the coder tests."""

import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "cavlc"))

from cavlc_ref import (BitWriter, SliceWriter, bits_to_bytes, escape, slice_header,  # noqa: E402
                       sps_pps, trailing_bits)
from mbgen import decodable, random_mb  # noqa: E402

OP_CODE, OP_SLICE_START, OP_SLICE_END, OP_ALIGN, OP_FRAME_END = range(5)
FRAME_TYPES = {"IDR": 0, "I": 1, "P": 2}
BEAT_BYTES = 16
STREAM_BEATS = 64
IDLE_LIMIT = 20000


def expected_stream(frame, items):
    """Bytes that the stream writer must emit for a frame's items."""
    out = b""
    bw = None
    for op, code, length, first_mb in items:
        if op == OP_SLICE_START:
            bw = BitWriter()
            slice_header(bw, first_mb, frame)
        elif op == OP_CODE:
            bw.put(code, length)
        elif op == OP_ALIGN:
            bw.align()
        elif op == OP_SLICE_END:
            trailing_bits(bw)
            header = 0x65 if frame["type"] == "IDR" else 0x61
            out += b"\x00\x00\x00\x01" + bytes([header]) + escape(bits_to_bytes(bw.text()))
    return out


def items_from_text(rng, text):
    """Items for a token text of the coder tests, with bit runs cut into random code lengths."""
    items = []
    for token in re.findall(r"S\d+;|[AEFM]|[01]+", text):
        if token.startswith("S"):
            items.append((OP_SLICE_START, 0, 0, int(token[1:-1])))
        elif token == "A":
            items.append((OP_ALIGN, 0, 0, 0))
        elif token == "E":
            items.append((OP_SLICE_END, 0, 0, 0))
        elif token == "F":
            items.append((OP_FRAME_END, 0, 0, 0))
        elif token == "M":
            items.append((OP_CODE, 0, 0, 0))
        else:
            while token:
                size = min(len(token), rng.choice([1, 1, 2, 3, 5, 8, 13, 19, 28, 32]))
                items.append((OP_CODE, int(token[:size], 2), size, 0))
                token = token[size:]
    return items


def check_emulation(stream):
    """No 00 00 00, 00 00 01 or 00 00 02 after a start code, and 00 00 03 followed by 00 to 03."""
    for payload in stream.split(b"\x00\x00\x00\x01")[1:]:
        for index in range(len(payload) - 2):
            window = payload[index:index + 3]
            assert window not in (b"\x00\x00\x00", b"\x00\x00\x01", b"\x00\x00\x02"), \
                f"start code emulation at payload byte {index}"
            if window == b"\x00\x00\x03" and index + 3 < len(payload):
                assert payload[index + 3] <= 3, f"needless emulation prevention at byte {index}"


class StreamBench:
    def __init__(self, dut, rng, ready_rate=0.7):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.beats = []
        self.hold_ready = False
        self.max_level = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("frame_type", "frame_qp", "frame_num", "idr_pic_id", "pps_id", "frame_start",
                     "frame_stop", "bits_valid", "bits_op", "bits_code", "bits_length",
                     "bits_first_mb", "bits_mb_end", "beat_ready"):
            getattr(dut, name).value = 0
        dut.log2_max_frame_num.value = 4
        dut.out_size.value = 1 << 20
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.drain())

    async def drain(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = (not self.hold_ready) and self.rng.random() < self.ready_rate
            dut.beat_ready.value = int(ready)
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            self.max_level = max(self.max_level, int(dut.out_level.value))
            if int(dut.beat_valid.value) and int(dut.beat_ready.value):
                self.beats.append((int(dut.beat_data.value), int(dut.beat_strb.value),
                                   int(dut.beat_last.value)))

    def written(self):
        """Bytes of the beats taken so far, with a check of the strobes and the last flag."""
        data = bytearray()
        for index, (word, strobes, last) in enumerate(self.beats):
            lanes = bin(strobes).count("1")
            assert strobes == (1 << lanes) - 1, f"beat {index} strobes {strobes:#x} not contiguous"
            assert lanes == BEAT_BYTES or last, f"partial beat {index} without last"
            assert not last or index == len(self.beats) - 1, f"beat {index} marked last early"
            data += word.to_bytes(BEAT_BYTES, "little")[:lanes]
        return bytes(data)

    async def begin_frame(self, frame, out_size=1 << 20):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.frame_type.value = FRAME_TYPES[frame["type"]]
        dut.frame_qp.value = frame["qp"]
        dut.frame_num.value = frame["frame_num"]
        dut.log2_max_frame_num.value = frame["log2_max_frame_num"]
        dut.idr_pic_id.value = frame["idr_pic_id"]
        dut.pps_id.value = frame["pps_id"]
        dut.out_size.value = out_size
        dut.frame_start.value = 1
        await FallingEdge(dut.clk)
        dut.frame_start.value = 0
        self.beats = []

    async def send(self, items, gap_rate=0.1):
        """Offer every item; the writer must take each within the idle limit."""
        dut = self.dut
        for op, code, length, first_mb in items:
            while self.rng.random() < gap_rate:
                dut.bits_valid.value = 0
                await FallingEdge(dut.clk)
            dut.bits_valid.value = 1
            dut.bits_op.value = op
            dut.bits_code.value = code | (self.rng.getrandbits(32 - length) << length if length < 32
                                          and op == OP_CODE and self.rng.random() < 0.3 else 0)
            dut.bits_length.value = length
            dut.bits_first_mb.value = first_mb
            dut.bits_mb_end.value = int(op == OP_CODE and length == 0)
            waited = 0
            while True:
                await RisingEdge(dut.clk)
                if int(dut.bits_ready.value):
                    break
                waited += 1
                assert waited < IDLE_LIMIT, "the stream writer stopped taking codes"
            await FallingEdge(dut.clk)
        dut.bits_valid.value = 0

    async def finish(self, expect_flushed=True):
        dut = self.dut
        waited = 0
        while expect_flushed and not int(dut.flushed.value):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < IDLE_LIMIT, "no flush at frame end"
        for _ in range(STREAM_BEATS * 4):
            await FallingEdge(dut.clk)
            if not int(dut.beat_valid.value) and int(dut.out_level.value) == 0:
                break
        for _ in range(4):
            await FallingEdge(dut.clk)
        return self.written()


def frame_cfg(rng, frame_type):
    log2 = rng.randrange(4, 17)
    return {"type": frame_type, "qp": rng.randrange(52), "pps_id": rng.randrange(256),
            "frame_num": 0 if frame_type == "IDR" else rng.randrange(1 << log2),
            "log2_max_frame_num": log2,
            "idr_pic_id": rng.choice([0, 1, 32766, 32767, 65534, 65535, rng.randrange(1 << 16)])}


def zero_heavy_items(rng, slices=3):
    """Slices of codes full of zero bytes, started at every bit offset."""
    items = []
    for number in range(slices):
        items.append((OP_SLICE_START, 0, 0, rng.randrange(1 << 14)))
        for offset in range(8):
            if offset:
                items.append((OP_CODE, rng.getrandbits(offset) | 1, offset, 0))
            for _ in range(rng.randrange(2, 6)):
                items.append((OP_CODE, 0, rng.randrange(16, 33), 0))
                items.append((OP_CODE, rng.randrange(0, 4), 8, 0))
            items.append((OP_CODE, 0, 24, 0))
            items.append((OP_CODE, rng.randrange(0, 256), 8, 0))
            if rng.random() < 0.3:
                items.append((OP_ALIGN, 0, 0, 0))
            items.append((OP_CODE, rng.getrandbits(20), 20, 0))
        items.append((OP_SLICE_END, 0, 0, 0))
    items.append((OP_FRAME_END, 0, 0, 0))
    return items


@cocotb.test()
async def test_emulation_prevention(dut):
    """Zero runs that end at every byte alignment, in IDR, I and P slices."""
    rng = random.Random(21)
    bench = StreamBench(dut, rng)
    await bench.start()
    for frame_type in ("IDR", "P", "I", "P"):
        frame = frame_cfg(rng, frame_type)
        items = zero_heavy_items(rng)
        want = expected_stream(frame, items)
        await bench.begin_frame(frame)
        await bench.send(items)
        got = await bench.finish()
        assert got == want, f"{frame_type}: {len(got)} bytes against {len(want)}, first difference " \
            f"at {next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), None)}"
        check_emulation(got)
        assert int(dut.stream_bytes.value) == len(want)
        assert not int(dut.overflow.value)
        escapes = want.count(bytes([0, 0, 3]))
        dut._log.info(f"{frame_type} frame: {len(want)} bytes and the byte count match, "
                      f"{escapes} emulation prevention bytes")


def pcm_frame_items(rng, frame, columns, rows, slice_rows):
    """A frame of coded and I_PCM MBs as the coder sends it, and the MBs."""
    kinds = ["PCM", "I16", "I4X4"] if frame["type"] != "P" else ["PCM", "INTER", "SKIP", "I16"]
    mbs = [decodable(random_mb(rng, rng.choice(kinds))) for _ in range(columns * rows)]
    per_slice = rows if slice_rows == 0 or slice_rows >= rows else slice_rows
    bw = BitWriter(marks=True)
    for first_row in range(0, rows, per_slice):
        first_mb = first_row * columns
        end = min(rows, first_row + per_slice) * columns
        bw.mark(f"S{first_mb};")
        writer = SliceWriter(bw, frame["type"] == "P", frame["qp"], columns)
        for address in range(first_mb, end):
            mx, my = address % columns, address // columns
            writer.write(mbs[address], mx, mx > 0, my > first_row, address == end - 1)
            bw.mark("M")
        bw.mark("E")
    bw.mark("F")
    return items_from_text(rng, bw.text()), mbs


@cocotb.test()
async def test_decoder_reads_the_stream(dut):
    """Slices of coded and I_PCM MBs through the writer, decoded by FFmpeg's H.264 decoder."""
    import av
    import numpy as np

    rng = random.Random(22)
    bench = StreamBench(dut, rng)
    await bench.start()
    columns, rows = 4, 3
    stream = sps_pps(16 * columns, 16 * rows, 6, pps_id=3)
    frames = []
    for number, frame_type in enumerate(["IDR", "P", "P"]):
        frame = {"type": frame_type, "qp": rng.randrange(52), "pps_id": 3, "frame_num": number,
                 "log2_max_frame_num": 6, "idr_pic_id": 9}
        items, mbs = pcm_frame_items(rng, frame, columns, rows, [0, 1, 2][number])
        await bench.begin_frame(frame)
        await bench.send(items)
        got = await bench.finish()
        assert got == expected_stream(frame, items), f"frame {number} bytes differ from the model"
        stream += got
        frames.append(mbs)
    codec = av.CodecContext.create("h264", "r")
    codec.options = {"err_detect": "explode"}
    pictures = []
    for packet in codec.parse(stream) + codec.parse(None):
        pictures.extend(codec.decode(packet))
    pictures.extend(codec.decode(None))
    assert len(pictures) == 3, f"{len(pictures)} pictures decoded"
    checked = 0
    for picture, mbs in zip(pictures, frames):
        planes = picture.to_ndarray(format="yuv420p")
        for address, mb in enumerate(mbs):
            if mb["kind"] != "PCM":
                continue
            mx, my = address % columns, address // columns
            luma = np.array(mb["pcm"][:256], dtype=np.uint8).reshape(16, 16)
            assert np.array_equal(planes[16 * my:16 * my + 16, 16 * mx:16 * mx + 16], luma), \
                f"PCM MB {address}"
            checked += 1
    dut._log.info(f"3 frames decoded without error, {checked} PCM MBs exact")


@cocotb.test()
async def test_overflow_at_every_offset(dut):
    """OUT_SIZE ends at every byte of the last beat: exactly OUT_SIZE bytes, then overflow."""
    rng = random.Random(23)
    bench = StreamBench(dut, rng, ready_rate=0.9)
    await bench.start()
    frame = frame_cfg(rng, "I")
    items = zero_heavy_items(rng, slices=2)
    want = expected_stream(frame, items)
    base = 16 * (len(want) // 32)
    for lane in range(BEAT_BYTES):
        out_size = base + lane + 1
        await bench.begin_frame(frame, out_size)
        await bench.send(items, gap_rate=0.0)
        got = await bench.finish(expect_flushed=False)
        assert got == want[:out_size], f"limit {out_size}: {len(got)} bytes written"
        assert int(dut.overflow.value) == 1, f"limit {out_size}: no overflow"
        assert not int(dut.flushed.value)
        assert int(dut.stream_bytes.value) == out_size
        assert bench.beats[-1][2] == 1, "the bytes before the limit end without a last beat"
    dut._log.info(f"limits {base + 1} to {base + BEAT_BYTES}: each wrote exactly OUT_SIZE bytes")

    # A stream that ends exactly at the limit is not an overflow
    await bench.begin_frame(frame, len(want))
    await bench.send(items)
    got = await bench.finish()
    assert got == want and not int(dut.overflow.value)
    dut._log.info("a stream of exactly OUT_SIZE bytes completes")


@cocotb.test()
async def test_full_buffer_and_stop(dut):
    """A full buffer stalls the codes; a stop lets them drain; the next frame starts clean."""
    rng = random.Random(24)
    bench = StreamBench(dut, rng)
    await bench.start()
    frame = frame_cfg(rng, "P")
    items = [(OP_SLICE_START, 0, 0, 0)] + [(OP_CODE, rng.getrandbits(32), 32, 0)
                                           for _ in range(800)]
    items += [(OP_SLICE_END, 0, 0, 0), (OP_FRAME_END, 0, 0, 0)]
    bench.hold_ready = True
    await bench.begin_frame(frame)
    sender = cocotb.start_soon(bench.send(items[:600], gap_rate=0.0))
    for _ in range(1500):
        await FallingEdge(dut.clk)
    assert not sender.done(), "codes taken with a full buffer"
    assert bench.max_level >= STREAM_BEATS, f"buffer filled to {bench.max_level} beats only"
    assert int(dut.bits_ready.value) == 0
    dut.frame_stop.value = 1
    await sender
    await bench.send(items[600:], gap_rate=0.0)
    dut._log.info(f"buffer held {bench.max_level} beats, codes drained after the stop")
    await FallingEdge(dut.clk)
    dut.frame_stop.value = 0
    bench.hold_ready = False

    # Frame after the stop
    frame = frame_cfg(rng, "IDR")
    items = zero_heavy_items(rng, slices=1)
    await bench.begin_frame(frame)
    await bench.send(items)
    got = await bench.finish()
    assert got == expected_stream(frame, items), "frame after a stop differs"
    dut._log.info("frame after the stop matches")


@cocotb.test()
async def test_reset_in_mid_frame(dut):
    """A reset in mid-slice, and a frame that starts in the first cycle after it."""
    rng = random.Random(25)
    bench = StreamBench(dut, rng)
    await bench.start()
    frame = frame_cfg(rng, "I")
    items = zero_heavy_items(rng, slices=2)
    await bench.begin_frame(frame)
    sender = cocotb.start_soon(bench.send(items))
    for _ in range(200):
        await FallingEdge(dut.clk)
    sender.cancel()
    dut.bits_valid.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.beat_valid.value) == 0 and int(dut.bits_ready.value) == 0
    dut.rst_n.value = 1
    frame = frame_cfg(rng, "P")
    items = zero_heavy_items(rng, slices=2)
    await bench.begin_frame(frame)
    await bench.send(items)
    got = await bench.finish()
    assert got == expected_stream(frame, items)
    dut._log.info("frame after a mid-frame reset matches")
