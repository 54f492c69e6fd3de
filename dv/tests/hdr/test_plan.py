# HDR block test plan cases

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, RisingEdge

from hdrmodel import typical_curves
from hdrtb import (Allocator, HdrBench, Interrupt, Reason, Stream, bank_base, check_output, check_reads, describe,
                   inject, make_job, make_value, place, predict)

ABORT = make_value("CTRL", ENABLE=1, ABORT=1)
RESUME = make_value("CTRL", ENABLE=1, RESUME=1)
TONE_OFFSET = 0x100
STATS_GUARD = bytes([0xA5]) * 16


async def setup(dut, seed, watchdog=600_000):
    bench = HdrBench(dut, seed=seed)
    await bench.start(watchdog=watchdog)
    return bench, np.random.default_rng(seed), Allocator(np.random.default_rng(seed + 100))


def new_job(bench, rng, allocator, width, height, **options):
    job = make_job(rng, width, height, **options)
    place(bench, job, allocator, rng=rng)
    predict(job)
    bench.placed = [*getattr(bench, "placed", []), job]
    return job


def verify(bench, jobs):
    """Check the output of the given frames, and that every frame placed so far read only its own rows"""
    problems = []
    for job in jobs:
        problems += check_output(bench, job)
    problems += check_reads(bench, bench.placed)
    problems += [f"AXI: {text}" for text in bench.dram.violations[:4]]
    for line in problems:
        bench.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    for job in jobs:
        bench.log.info("%s matches the model", describe(job))


async def wait_interrupt(bench, bits, timeout=200_000):
    """Wait until one of the INT_STATUS bits is set, then clear what was set and return it"""
    start = bench.cycle
    while True:
        pending = await bench.read("INT_STATUS")
        if pending & bits:
            await bench.write("INT_STATUS", pending)
            return pending
        assert bench.cycle - start < timeout, f"INT_STATUS 0x{pending:x} after {timeout} cycles"
        if str(bench.dut.irq.value) != "1":
            await First(RisingEdge(bench.dut.irq), ClockCycles(bench.dut.clk, 256))


async def wait_busy(bench, busy, timeout=100_000):
    for _ in range(timeout // 8):
        if (await bench.fields("STATUS"))["BUSY"] == busy:
            return
        await bench.cycles(8)
    raise AssertionError(f"STATUS.BUSY never became {busy}")


async def stage(bench, job):
    """Write a frame's registers without pushing it"""
    frame, placement = job.frame, job.place
    mode = make_value("FRAME_MODE", CFA=frame.cfa, EXPOSURES=frame.exposures, REF_ENABLE=int(frame.ref_enable),
                      BANK=frame.bank)
    settings = {"FRAME_WIDTH": frame.width, "FRAME_HEIGHT": frame.height, "FRAME_MODE": mode,
                "FRAME_ID": frame.frame_id, "E1_RATIO": frame.e1_ratio, "E2_RATIO": frame.e2_ratio,
                "STATS_BASE": placement.stats}
    for stream, (base, stride) in placement.streams.items():
        settings[f"{stream}_BASE"] = base
        settings[f"{stream}_STRIDE"] = stride
    for name, value in settings.items():
        await bench.write(name, value)


async def push_staged(bench):
    await bench.write("PUSH", 1)
    return (await bench.fields("PUSH_STATUS"))["REASON"]


async def run_clean(bench, rng, allocator, frame_id, done_before):
    """Run one frame after an error or abort and check it against the model"""
    job = new_job(bench, rng, allocator, 24, 8, exposures=2, cfa=1, ref_enable=True, frame_id=frame_id)
    assert await bench.push(job) == Reason.ACCEPTED, f"{describe(job)} refused"
    done = await bench.wait_frames(done_before + 1)
    assert done["FRAME_ID"] == frame_id, f"DONE_STATUS names frame {done['FRAME_ID']}, expected {frame_id}"
    verify(bench, [job])


@cocotb.test()
async def test_error_on_each_stream(dut):
    """An error response on each of the six streams halts the block with the stream in ERR_STATUS"""
    bench, rng, allocator = await setup(dut, 21)
    curves = typical_curves()
    await bench.program_curves(0, curves)
    await bench.program_globals(make_job(rng, 16, 8).globals_)

    # Resume while not halted is ignored
    await bench.write("CTRL", RESUME)
    status = await bench.fields("STATUS")
    assert status == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"STATUS {status} after RESUME"
    assert await bench.read("INT_STATUS") == 0, "RESUME while not halted raised an interrupt"

    cases = [(Stream.E0, 2), (Stream.E1, 3), (Stream.E2, 2), (Stream.REF, 3), (Stream.OUT, 2), (Stream.STATS, 3)]
    done_count = 0
    for index, (stream, resp) in enumerate(cases):
        frame_id = 0x300 + index
        job = new_job(bench, rng, allocator, 32, 8, exposures=3, cfa=index % 4, ref_enable=True,
                      frame_id=frame_id, curves=curves)
        rule = inject(bench, job, stream.name, resp, first_row=2, rows=1)
        bench.log.info("error %d on stream %s of %s", resp, stream.name, describe(job))
        assert await bench.push(job) == Reason.ACCEPTED, f"{describe(job)} refused"
        pending = await wait_interrupt(bench, Interrupt.FRAME_ERROR | Interrupt.FRAME_DONE)
        assert pending & Interrupt.FRAME_ERROR, f"stream {stream.name}: INT_STATUS 0x{pending:x}, no FRAME_ERROR"
        assert not pending & Interrupt.FRAME_DONE, f"stream {stream.name}: the failed frame completed"
        assert rule.hits > 0, f"stream {stream.name}: no burst took the error"

        # Error status, halt and the record
        error = await bench.fields("ERR_STATUS")
        expected = {"STREAM": int(stream), "RESP": resp, "VALID": 1, "FRAME_ID": frame_id}
        assert error == expected, f"ERR_STATUS {error}, expected {expected}"
        status = await bench.fields("STATUS")
        assert status["HALTED"] == 1 and status["BUSY"] == 0, f"STATUS {status} after the error"
        done = await bench.fields("DONE_STATUS")
        assert done["COUNT"] == done_count, f"DONE_STATUS.COUNT {done['COUNT']} after a failed frame"
        record = bench.dram.fetch(job.place.stats, len(STATS_GUARD))
        assert record == STATS_GUARD, f"stream {stream.name}: a statistics record was written"

        # Leave the halt by resume or abort, then run a clean frame
        bench.dram.clear_errors()
        await bench.write("CTRL", RESUME if index % 2 == 0 else ABORT)
        if index % 2:
            await wait_interrupt(bench, Interrupt.ABORT_DONE)
        status = await bench.fields("STATUS")
        assert status["HALTED"] == 0, f"STATUS {status} after leaving the halt"
        await run_clean(bench, rng, allocator, 0x380 + index, done_count)
        done_count += 1


@cocotb.test()
async def test_bank_switch(dut):
    """A frame on bank 1 runs while bank 0 is rewritten, and the next frame uses the new bank 0"""
    bench, rng, allocator = await setup(dut, 22)
    first_curves = typical_curves(knee=8.0)
    second_curves = typical_curves(knee=32.0, motion=(6, 256, 900))
    await bench.program_curves(0, first_curves)
    await bench.program_curves(1, first_curves)
    first = new_job(bench, rng, allocator, 160, 24, exposures=2, cfa=2, ref_enable=True, frame_id=0x410, bank=1,
                    curves=first_curves)
    second = new_job(bench, rng, allocator, 40, 8, exposures=3, cfa=0, ref_enable=True, frame_id=0x411, bank=0,
                     curves=second_curves)
    assert not np.array_equal(first_curves.tone, second_curves.tone)
    await bench.program_globals(first.globals_)
    assert await bench.push(first) == Reason.ACCEPTED
    await wait_busy(bench, 1)

    # A write into the running bank is refused while the frame runs
    tone = bank_base(1) + TONE_OFFSET
    before = await bench.read_addr(tone)
    resp = await bench.write_raw(tone, before ^ 0x3F)
    assert (await bench.fields("STATUS"))["BUSY"], "the frame ended before the write into its bank"
    assert resp == 2, f"a write into the running bank answered {resp}"
    assert await bench.read_addr(tone) == before, "a refused write changed the running bank"

    # Rewrite the free bank while the frame runs
    await bench.program_curves(0, second_curves)
    assert await bench.push(second) == Reason.ACCEPTED
    await bench.wait_frames(2)
    verify(bench, [first, second])


@cocotb.test()
async def test_push_while_aborting(dut):
    """A push accepted while an abort is in progress is emptied with the queue"""
    bench, rng, allocator = await setup(dut, 23)
    curves = typical_curves()
    await bench.program_curves(0, curves)
    running = new_job(bench, rng, allocator, 256, 16, exposures=3, cfa=1, ref_enable=True, frame_id=0x420,
                      curves=curves)
    late = new_job(bench, rng, allocator, 32, 8, exposures=1, cfa=0, frame_id=0x421, curves=curves)
    await bench.program_globals(running.globals_)
    assert await bench.push(running) == Reason.ACCEPTED
    await wait_busy(bench, 1)

    # Stage the late frame, then abort and push it at once
    await stage(bench, late)
    await bench.write("CTRL", ABORT)
    reason = await push_staged(bench)
    assert reason == Reason.ACCEPTED, f"push while aborting refused with reason {reason}"
    pending = await wait_interrupt(bench, Interrupt.ABORT_DONE)
    assert not pending & Interrupt.FRAME_DONE, "the aborted frame completed"
    status = await bench.fields("STATUS")
    assert status["QUEUE_LEVEL"] == 0 and status["BUSY"] == 0 and status["ABORTING"] == 0, \
        f"STATUS {status} after the abort"
    await bench.cycles(2000)
    done = await bench.fields("DONE_STATUS")
    assert done["COUNT"] == 0, f"{done['COUNT']} frames completed after the abort"
    out_base = late.place.streams["OUT"][0]
    assert not bench.dram.writes_in(out_base, late.place.stats + 512), "the emptied frame was written"
    await run_clean(bench, rng, allocator, 0x422, 0)


@cocotb.test()
async def test_abort_twice(dut):
    """A second abort during the teardown of the first is absorbed, with one ABORT_DONE"""
    bench, rng, allocator = await setup(dut, 24)
    curves = typical_curves()
    await bench.program_curves(0, curves)
    job = new_job(bench, rng, allocator, 128, 16, exposures=2, cfa=3, ref_enable=True, frame_id=0x430,
                  curves=curves)
    await bench.program_globals(job.globals_)
    assert await bench.push(job) == Reason.ACCEPTED
    await wait_busy(bench, 1)
    await bench.cycles(300)

    # The teardown lasts at least the pipeline drain, so the second write lands inside it
    await bench.write("CTRL", ABORT)
    await bench.write("CTRL", ABORT)
    pending = await wait_interrupt(bench, Interrupt.ABORT_DONE)
    assert not pending & (Interrupt.FRAME_DONE | Interrupt.FRAME_ERROR), f"INT_STATUS 0x{pending:x}"
    await bench.cycles(200)
    assert await bench.read("INT_STATUS") == 0, "a second ABORT_DONE followed"
    status = await bench.fields("STATUS")
    assert status == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"STATUS {status}"
    await run_clean(bench, rng, allocator, 0x431, 0)


async def count_write_requests(bench, counts):
    """Count accepted write bursts on the memory port"""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        if str(dut.m_axi_awvalid.value) == "1" and str(dut.m_axi_awready.value) == "1":
            counts["aw"] += 1


@cocotb.test()
async def test_write_responses_held(dut):
    """Write responses held back until the block stops issuing write bursts, then the frame completes"""
    bench, rng, allocator = await setup(dut, 25)
    curves = typical_curves()
    await bench.program_curves(0, curves)
    job = new_job(bench, rng, allocator, 256, 16, exposures=1, cfa=2, frame_id=0x440, curves=curves)
    await bench.program_globals(job.globals_)
    counts = {"aw": 0}
    monitor = cocotb.start_soon(count_write_requests(bench, counts))

    # Let the memory queue 16 responses instead of its default of two, so that the block's own
    # limit stops the bursts, and hold every response until no new burst has been issued for a while
    bench.dram.write_if.b_channel.queue_occupancy_limit = 16
    bench.dram.set_stalls(0.3, 1.0)
    responses = len(bench.write_responses)
    assert await bench.push(job) == Reason.ACCEPTED
    last, quiet = 0, 0
    while quiet < 1000:
        await bench.cycles(100)
        quiet = quiet + 100 if counts["aw"] == last else 0
        last = counts["aw"]
    waiting = counts["aw"] - (len(bench.write_responses) - responses)
    bench.log.info("%d write bursts issued, %d waiting for their responses", counts["aw"], waiting)
    assert waiting > 0, "no write burst was issued"
    assert (await bench.fields("DONE_STATUS"))["COUNT"] == 0, "the frame completed without its responses"

    # Release the responses and check the frame
    bench.dram.set_stalls(0.3, 0.3)
    await bench.wait_frames(1)
    monitor.cancel()
    verify(bench, [job])
