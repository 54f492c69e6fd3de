# Encoder abort cases of the coverage plan

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from sqbtb.regs import Resp

from encmodel import IDR
from enctb import STREAMS, H, describe, make_job, open_bench, place, push_accepted, run_jobs, verify
from enctb.scenes import regs, texture

IDLE = {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}


def intra_frame(bench, allocator, seed, frame_id, width, height):
    job = make_job(regs(frame_type=IDR, width=width, height=height), texture(width, height, seed), frame_id)
    return place(bench, job, allocator)


async def first_read_error(dut):
    """Return in the cycle of the first read beat with an error response"""
    while True:
        await RisingEdge(dut.clk)
        taken = str(dut.m_axi_rvalid.value) == "1" and str(dut.m_axi_rready.value) == "1"
        if taken and int(dut.m_axi_rresp.value) != 0:
            return


async def abort_now(bench):
    """Write ABORT and check that the abort is in progress or already done"""
    await bench.control(enable=1, abort=1)
    status = await bench.status()
    bench.log.info("STATUS after the abort write: %s", status)
    pending = await bench.read("INT_STATUS")
    assert status["ABORTING"] or pending & H.INT_ABORT_DONE, f"STATUS {status}, INT_STATUS 0x{pending:x}"


async def fresh_frame(bench, allocator, seed, frame_id):
    """A new IDR frame after the abort matches the model"""
    bench.dram.clear_errors()
    job = intra_frame(bench, allocator, seed, frame_id, 32, 32)
    bench.dram.reads.clear()
    bench.dram.writes.clear()
    await run_jobs(bench, [job])
    verify(bench, [job])


@cocotb.test()
async def test_abort_draining(dut):
    """ABORT after the only MB of a frame is handed over and before the frame completes"""
    bench, rng, allocator = await open_bench(dut, 310)
    previous = await bench.done_record()
    running = intra_frame(bench, allocator, 310, 0x80, 16, 16)
    queued = intra_frame(bench, allocator, 311, 0x81, 16, 16)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)

    # Abort at the first write burst, which comes after the hand-over of the only MB
    while bench.aw_requests == 0:
        await ClockCycles(dut.clk, 2)
    bench.log.info("first write burst at cycle %d, aborting %s", bench.cycle, describe(running))
    await abort_now(bench)

    # Check the teardown without an error
    pending = await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=100_000)
    assert not pending & (H.INT_FRAME_ERROR | H.INT_FRAME_DONE), f"INT_STATUS 0x{pending:x} after the abort"
    error = await bench.error_status()
    assert not error["VALID"], f"ERR_STATUS {error} after an abort without an error"
    status = await bench.status()
    assert status == IDLE, f"STATUS {status} after ABORT_DONE"
    assert await bench.done_record() == previous, "the aborted frame changed the done record"
    assert bench.reads_outstanding() == 0 and bench.writes_outstanding() == 0, "bursts outstanding after abort"
    await fresh_frame(bench, allocator, 312, 0x82)


@cocotb.test()
async def test_abort_in_teardown(dut):
    """ABORT during the teardown that a read error starts: error and abort reported together"""
    bench, rng, allocator = await open_bench(dut, 320, read_latency=300)
    previous = await bench.done_record()
    failing = intra_frame(bench, allocator, 320, 0x90, 64, 48)
    queued = intra_frame(bench, allocator, 321, 0x91, 64, 48)
    luma = failing.src
    bench.dram.inject(luma.luma + 16 * luma.stride, luma.luma + 32 * luma.stride, Resp.SLVERR)
    await push_accepted(bench, failing)
    await push_accepted(bench, queued)

    # Abort as soon as the error response arrives, while the MB in flight finishes
    await first_read_error(dut)
    bench.log.info("error response at cycle %d, aborting %s", bench.cycle, describe(failing))
    await abort_now(bench)

    # Check that the error and the abort end together and the block is not halted
    pending = await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=200_000)
    expected_bits = H.INT_ABORT_DONE | H.INT_FRAME_ERROR
    assert pending & expected_bits == expected_bits, f"INT_STATUS 0x{pending:x} without both bits"
    assert not pending & H.INT_FRAME_DONE, f"INT_STATUS 0x{pending:x} with FRAME_DONE"
    error = await bench.error_status()
    expected = {"STREAM": STREAMS["SRC"], "RESP": Resp.SLVERR, "OVERFLOW": False, "VALID": True, "FRAME_ID": 0x90}
    assert error == expected, f"ERR_STATUS {error}, expected {expected}"
    status = await bench.status()
    assert status == IDLE, f"STATUS {status} after ABORT_DONE"
    assert await bench.done_record() == previous, "the failed frame changed the done record"
    assert bench.reads_outstanding() == 0 and bench.writes_outstanding() == 0, "bursts outstanding after abort"
    await fresh_frame(bench, allocator, 322, 0x92)
