"""Entropy coder and stream writer together, from coefficient rows to stream beats."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "cavlc"))

from cavlc_ref import frame_stream, sps_pps  # noqa: E402
from mbgen import decodable, random_mb  # noqa: E402
from test_cavlc import buffer_rows  # noqa: E402

FRAME_TYPES = {"IDR": 0, "I": 1, "P": 2}
BEAT_BYTES = 16
IDLE_LIMIT = 100000


class EntropyBench:
    def __init__(self, dut, rng, ready_rate=0.6):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.beats = []
        self.taken = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("frame_type", "frame_qp", "frame_width", "frame_num", "idr_pic_id", "pps_id",
                     "frame_start", "frame_stop", "wr_valid", "wr_row", "wr_data", "commit",
                     "beat_ready"):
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
            dut.beat_ready.value = int(self.rng.random() < self.ready_rate)
            await RisingEdge(dut.clk)
            if int(dut.taken.value):
                self.taken += 1
            if int(dut.beat_valid.value) and int(dut.beat_ready.value):
                self.beats.append((int(dut.beat_data.value), int(dut.beat_strb.value),
                                   int(dut.beat_last.value)))

    async def run_frame(self, frame, mbs, columns, slice_rows):
        """Code one frame and return its stream bytes."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.frame_type.value = FRAME_TYPES[frame["type"]]
        dut.frame_qp.value = frame["qp"]
        dut.frame_width.value = 16 * columns
        dut.frame_num.value = frame["frame_num"]
        dut.log2_max_frame_num.value = frame["log2_max_frame_num"]
        dut.idr_pic_id.value = frame["idr_pic_id"]
        dut.pps_id.value = frame["pps_id"]
        dut.frame_start.value = 1
        await FallingEdge(dut.clk)
        dut.frame_start.value = 0
        self.beats = []
        start_cycle = self.taken
        for rows in buffer_rows(mbs, columns, slice_rows):
            waited = 0
            while not int(dut.space.value):
                await FallingEdge(dut.clk)
                waited += 1
                assert waited < IDLE_LIMIT, "no free half in the coefficient buffer"
            for row, data in rows:
                dut.wr_valid.value = 1
                dut.wr_row.value = row
                dut.wr_data.value = data
                await FallingEdge(dut.clk)
            dut.wr_valid.value = 0
            dut.commit.value = 1
            await FallingEdge(dut.clk)
            dut.commit.value = 0
        waited = 0
        while not (int(dut.flushed.value) and self.beats and self.beats[-1][2]):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < IDLE_LIMIT, "the frame's last beat never came"
        assert self.taken - start_cycle == len(mbs), "not every MB was taken once"
        data = bytearray()
        for word, strobes, _ in self.beats:
            data += word.to_bytes(BEAT_BYTES, "little")[:bin(strobes).count("1")]
        assert int(dut.stream_bytes.value) == len(data)
        return bytes(data)


@cocotb.test()
async def test_frames_decode(dut):
    """IDR and P frames through both units: the model's bytes, and FFmpeg decodes them."""
    import av
    import numpy as np

    rng = random.Random(31)
    bench = EntropyBench(dut, rng)
    await bench.start()
    columns, rows = 5, 3
    stream = sps_pps(16 * columns, 16 * rows, 5, pps_id=2)
    frames = []
    plans = [("IDR", ["PCM", "I16", "I4X4"], 0), ("P", ["PCM", "INTER", "SKIP", "SKIP", "I16"], 1),
             ("P", ["INTER", "SKIP", "PCM", "I4X4"], 2), ("I", ["PCM", "I16", "I4X4"], 1)]
    for number, (frame_type, kinds, slice_rows) in enumerate(plans):
        frame = {"type": frame_type, "qp": rng.randrange(52), "pps_id": 2, "frame_num": number,
                 "log2_max_frame_num": 5, "idr_pic_id": 40000}
        mbs = [decodable(random_mb(rng, rng.choice(kinds))) for _ in range(columns * rows)]
        got = await bench.run_frame(frame, mbs, columns, slice_rows)
        want = frame_stream(frame, mbs, columns, slice_rows)
        assert got == want, f"frame {number}: {len(got)} bytes against {len(want)} from the model"
        dut._log.info(f"frame {number} ({frame_type}): {len(got)} bytes equal to the model's")
        stream += got
        frames.append(mbs)

    codec = av.CodecContext.create("h264", "r")
    codec.options = {"err_detect": "explode"}
    pictures = []
    for packet in codec.parse(stream) + codec.parse(None):
        pictures.extend(codec.decode(packet))
    pictures.extend(codec.decode(None))
    assert len(pictures) == len(plans), f"{len(pictures)} pictures decoded"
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
    dut._log.info(f"{len(pictures)} frames decoded without error, {checked} PCM MBs exact")
