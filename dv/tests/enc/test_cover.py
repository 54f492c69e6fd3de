# Encoder abort and push timing cases

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from sqbtb.regs import Resp

from encmodel import IDR
from enctb import (REASONS, STREAMS, H, check_frame, describe, frame_registers, make_job, open_bench, place,
                   push_accepted, run_jobs, verify)
from enctb.scenes import regs, texture

IDLE = {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}
ATTEMPTS = 8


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


class PortTrace:
    """Cycles of register write responses and of read requests, and a hold on write responses"""

    def __init__(self, bench):
        self.bench = bench
        self.holding = False
        self.responses = []
        bench.dram.write_if.b_channel.set_pause_generator(self._pauses())
        cocotb.start_soon(self._watch())

    def _pauses(self):
        while True:
            yield self.holding

    async def _watch(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            if str(dut.s_axil_bvalid.value) == "1" and str(dut.s_axil_bready.value) == "1":
                self.responses.append(self.bench.cycle)

    async def response_after(self, cycle):
        return await self._first_after(lambda: self.responses, cycle)

    async def read_after(self, cycle):
        return await self._first_after(lambda: [c for c, _ in self.bench.ar_starts], cycle)

    async def _first_after(self, cycles, cycle, timeout=20_000):
        """First recorded cycle after cycle, waiting for it if it has not come yet"""
        for _ in range(timeout):
            later = [c for c in cycles() if c > cycle]
            if later:
                return later[0]
            await RisingEdge(self.bench.dut.clk)
        raise AssertionError(f"nothing recorded in {timeout} cycles after cycle {cycle}")


async def stage(bench, job):
    """Write a frame's registers without pushing it, and let the push checks settle"""
    for name, value in frame_registers(job).items():
        await bench.write(name, value)
    await ClockCycles(bench.dut.clk, 16)


async def write_push(bench):
    await bench.write("PUSH", H.PUSH_GO)
    status = await bench.read("PUSH_STATUS")
    return H.PUSH_REASON(status)


@cocotb.test()
async def test_push_in_take_cycle(dut):
    """A push taken in the cycle in which frame control takes the queued frame"""
    bench, rng, allocator = await open_bench(dut, 330, request_stall=0, b_stall=0, r_stall=0)
    trace = PortTrace(bench)
    frame_id = 0xA0

    # Measure from a take that ENABLE starts: the take is in the cycle of the CTRL write response
    await bench.control(enable=0)
    first = intra_frame(bench, allocator, 330, frame_id, 16, 16)
    await push_accepted(bench, first)
    start = bench.cycle
    await bench.control(enable=1)
    take = await trace.response_after(start)
    request_lag = await trace.read_after(take) - take
    await bench.wait_frames(1)
    problems = check_frame(bench, first, record=False)
    bench.log.info("first read request %d cycles after a take", request_lag)

    # Hold the running frame at its write responses, release them and push after a varied delay
    delay = 0
    for attempt in range(ATTEMPTS):
        jobs = [intra_frame(bench, allocator, 331 + index, frame_id + 1 + 3 * attempt + index, 16, 16)
                for index in range(3)]
        base = H.DONE_COUNT(await bench.read("DONE_STATUS"))
        trace.holding = True
        await push_accepted(bench, jobs[0])
        await push_accepted(bench, jobs[1])
        await stage(bench, jobs[2])
        while True:
            requests = bench.aw_requests
            await ClockCycles(dut.clk, 500)
            if requests and bench.aw_requests == requests:
                break
        assert (await bench.status())["QUEUE_LEVEL"] == 1, "the second frame is not queued"

        release = bench.cycle
        if delay >= 0:
            trace.holding = False
            if delay:
                await ClockCycles(dut.clk, delay)
            issued = bench.cycle
            reason = await write_push(bench)
        else:
            issued = bench.cycle
            pushing = cocotb.start_soon(write_push(bench))
            await ClockCycles(dut.clk, -delay)
            release = bench.cycle
            trace.holding = False
            reason = await pushing
        assert reason == REASONS["OK"], f"a push with one frame queued was refused with reason {reason}"

        # Compare the take that the read request shows with the push's write response
        done = await bench.wait_frames(base + 3)
        take = await trace.read_after(release) - request_lag
        push_commit = await trace.response_after(issued) - 1
        bench.log.info("attempt %d: delay %d, push at cycle %d, take at cycle %d", attempt, delay, push_commit,
                       take)
        jobs[2].done = await bench.done_record()
        for index, job in enumerate(jobs):
            problems += check_frame(bench, job, record=index == 2)
        assert H.DONE_FRAME_ID(done) == jobs[2].frame_id, f"DONE_STATUS 0x{done:x} after the pushed frame"
        if push_commit == take:
            break
        delay += take - push_commit

    for line in problems:
        bench.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
