# Encoder burst errors, overflow, abort, halt and reset in mid-frame

import cocotb
from cocotb.triggers import ClockCycles
from sqbtb.regs import Resp

from encmodel import I_FRAME, IDR, P_FRAME
from enctb import (STREAMS, H, check_frame, describe, make_job, open_bench, place, predict, push_accepted,
                   read_stream, run_jobs, verify)
from enctb.frames import GUARD, load_reference
from enctb.scenes import noise, regs, side_for, texture
from enctb.steps import collect_records

WIDTH, HEIGHT = 48, 32
COUNT = (WIDTH // 16) * (HEIGHT // 16)


def victim(bench, allocator, seed, frame_id, **fields):
    """A P frame with side information on a reference loaded from sample arrays"""
    side = side_for(WIDTH, HEIGHT)
    side["flags"] = 1
    side["mv_x"] = 5
    side["mv_y"] = -3
    settings = dict(frame_type=P_FRAME, frame_num=1, width=WIDTH, height=HEIGHT, side_enable=True)
    settings.update(fields)
    job = make_job(regs(**settings), texture(WIDTH, HEIGHT, seed), frame_id, side=side,
                   ref=texture(WIDTH, HEIGHT, seed + 1))
    load_reference(bench, job, allocator)
    return place(bench, job, allocator, ref_planes=job.ref_planes)


def independent(bench, allocator, seed, frame_id, frame_type=I_FRAME, **fields):
    job = make_job(regs(frame_type=frame_type, frame_num=0 if frame_type == IDR else 2, width=WIDTH,
                        height=HEIGHT, **fields), texture(WIDTH, HEIGHT, seed), frame_id)
    return place(bench, job, allocator)


def error_range(job, stream):
    """Addresses of MB row 1 of a stream, and the bound on ERR_MB that the range gives"""
    row = lambda planes: (planes.luma + 16 * planes.stride, planes.luma + 32 * planes.stride)  # noqa: E731
    if stream == "SRC":
        return row(job.src), ("at most", WIDTH // 16)
    if stream == "REF":
        return row(job.ref_planes), None
    if stream == "SIDE":
        return (job.side_base + 16, job.side_base + 8 * COUNT), None
    if stream == "REC":
        return row(job.rec), ("at least", WIDTH // 16)
    return (job.out_base + 64, job.out_base + job.out_size), None


async def wait_error(bench, timeout=400_000):
    pending = await bench.wait_interrupt(H.INT_FRAME_ERROR | H.INT_FRAME_DONE | H.INT_ABORT_DONE, timeout)
    assert pending & H.INT_FRAME_ERROR, f"INT_STATUS 0x{pending:x} without FRAME_ERROR"
    return pending


async def quiet_for(bench, cycles):
    """No request is issued for cycles cycles"""
    reads, writes = len(bench.ar_starts), bench.aw_requests
    await ClockCycles(bench.dut.clk, cycles)
    assert (len(bench.ar_starts), bench.aw_requests) == (reads, writes), "requests issued while halted or idle"


async def burst_error(dut, stream, resp, then, seed):
    """An error on one stream in mid-frame, then RESUME (queued frame runs) or ABORT and an IDR frame"""
    bench, rng, allocator = await open_bench(dut, seed)
    previous = await bench.done_record()
    failing = victim(bench, allocator, seed, 0x10)
    queued = independent(bench, allocator, seed + 2, 0x11)
    (low, high), bound = error_range(failing, stream)
    writes = stream in ("REC", "OUT")
    rule = bench.dram.inject(low, high, resp, reads=not writes, writes=writes)
    await push_accepted(bench, failing)
    await push_accepted(bench, queued)
    await wait_error(bench)
    await bench.write("INT_STATUS", H.INT_ALL)

    # Error capture
    error = await bench.error_status()
    err_mb = H.ERR_MB_ADDR(await bench.read("ERR_MB"))
    status = await bench.status()
    bench.log.info("%s %s: ERR_STATUS %s, ERR_MB %d, STATUS %s, %d error bursts", stream, Resp(resp).name, error,
                   err_mb, status, rule.hits)
    expected = {"STREAM": STREAMS[stream], "RESP": resp, "OVERFLOW": False, "VALID": True, "FRAME_ID": 0x10}
    assert error == expected, f"ERR_STATUS {error}, expected {expected}"
    assert err_mb < COUNT, f"ERR_MB {err_mb} is past the frame"
    if bound and bound[0] == "at most":
        assert err_mb <= bound[1], f"ERR_MB {err_mb} is past MB {bound[1]}, whose data failed"
    if bound and bound[0] == "at least":
        assert err_mb >= bound[1], f"ERR_MB {err_mb} is before MB {bound[1]}, whose REC failed"
    assert status == {"BUSY": False, "HALTED": True, "ABORTING": False, "QUEUE_LEVEL": 1}, f"STATUS {status}"
    assert bench.reads_outstanding() == 0 and bench.writes_outstanding() == 0, "bursts outstanding when halted"
    assert await bench.done_record() == previous, "the failed frame changed the done record"
    await quiet_for(bench, 1000)
    bench.dram.clear_errors()

    if then == "resume":
        bench.done_base = H.DONE_COUNT(previous["DONE_STATUS"])
        collector = cocotb.start_soon(collect_records(bench, [queued]))
        await bench.control(enable=1, resume=1)
        await collector
        problems = check_frame(bench, queued)
        assert not problems, f"{len(problems)} problems, first: {problems[0]}"
        bench.log.info("%s ran after RESUME and matches the model", describe(queued))
        return

    # Abort while halted empties the queue, then a new IDR frame runs
    await bench.control(enable=1, abort=1)
    pending = await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)
    assert not pending & H.INT_FRAME_ERROR, "abort while halted raised FRAME_ERROR"
    status = await bench.status()
    assert status == {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}, f"STATUS {status}"
    await quiet_for(bench, 1000)
    fresh = independent(bench, allocator, seed + 3, 0x12, frame_type=IDR)
    bench.dram.reads.clear()
    bench.dram.writes.clear()
    await run_jobs(bench, [fresh])
    verify(bench, [fresh])


@cocotb.test()
async def test_side_slverr_resume(dut):
    await burst_error(dut, "SIDE", Resp.SLVERR, "resume", 201)


@cocotb.test()
async def test_side_decerr_abort(dut):
    await burst_error(dut, "SIDE", Resp.DECERR, "abort", 202)


@cocotb.test()
async def test_src_slverr_abort(dut):
    await burst_error(dut, "SRC", Resp.SLVERR, "abort", 203)


@cocotb.test()
async def test_src_decerr_resume(dut):
    await burst_error(dut, "SRC", Resp.DECERR, "resume", 204)


@cocotb.test()
async def test_ref_slverr_resume(dut):
    await burst_error(dut, "REF", Resp.SLVERR, "resume", 205)


@cocotb.test()
async def test_ref_decerr_abort(dut):
    await burst_error(dut, "REF", Resp.DECERR, "abort", 206)


@cocotb.test()
async def test_rec_slverr_abort(dut):
    await burst_error(dut, "REC", Resp.SLVERR, "abort", 207)


@cocotb.test()
async def test_rec_decerr_resume(dut):
    await burst_error(dut, "REC", Resp.DECERR, "resume", 208)


@cocotb.test()
async def test_out_slverr_resume(dut):
    await burst_error(dut, "OUT", Resp.SLVERR, "resume", 209)


@cocotb.test()
async def test_out_decerr_abort(dut):
    await burst_error(dut, "OUT", Resp.DECERR, "abort", 210)


async def check_overflow(bench, job, out_size):
    """FRAME_ERROR with OVERFLOW, the stream's first OUT_SIZE bytes written and none past them"""
    error = await bench.error_status()
    expected = {"STREAM": STREAMS["OUT"], "RESP": 0, "OVERFLOW": True, "VALID": True, "FRAME_ID": job.frame_id}
    assert error == expected, f"ERR_STATUS {error}, expected {expected}"
    done_bytes = await bench.read("DONE_BYTES")
    assert done_bytes == out_size, f"DONE_BYTES {done_bytes} after an overflow at OUT_SIZE {out_size}"
    written = read_stream(bench, job, out_size)
    assert written == job.expected.stream[:out_size], "the stream below OUT_SIZE differs from the model"
    tail = bench.dram.fetch(job.out_base + out_size, 256)
    assert tail == bytes([GUARD]) * 256, f"bytes written at or past OUT_BASE + OUT_SIZE ({out_size})"
    status = await bench.status()
    assert status["HALTED"] and not status["BUSY"], f"STATUS {status}"


@cocotb.test()
async def test_overflow_offsets(dut):
    """Overflow at several offsets, then abort and push the frame again with room"""
    bench, rng, allocator = await open_bench(dut, 220)
    planes = texture(WIDTH, HEIGHT, 220)
    for index, fraction in enumerate((0.0, 0.33, 0.5, 0.999)):
        job = make_job(regs(frame_type=IDR, width=WIDTH, height=HEIGHT, qp=22), planes, 0x20 + index)
        length = len(predict(job).stream)
        out_size = max(H.MIN_OUT_SIZE, int(fraction * length) | 1) if fraction < 0.99 else length - 1
        place(bench, job, allocator, out_size=out_size)
        bench.log.info("overflow at %d of %d stream bytes", out_size, length)
        await push_accepted(bench, job)
        await wait_error(bench)
        await bench.write("INT_STATUS", H.INT_ALL)
        await check_overflow(bench, job, out_size)
        await bench.control(enable=1, abort=1)
        await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)
        again = make_job(job.regs, planes, job.frame_id + 0x100)
        place(bench, again, allocator)
        bench.dram.writes.clear()
        bench.dram.reads.clear()
        await run_jobs(bench, [again])
        verify(bench, [again])


@cocotb.test()
async def test_overflow_abort_push_again(dut):
    """Frame n overflows with frame n+1 queued; abort, push both again and check both"""
    bench, rng, allocator = await open_bench(dut, 221)
    first = texture(WIDTH, HEIGHT, 221)
    second = texture(WIDTH, HEIGHT, 222)
    n = make_job(regs(frame_type=IDR, width=WIDTH, height=HEIGHT), first, 0x30)
    place(bench, n, allocator, out_size=128)
    follower = make_job(regs(frame_type=P_FRAME, frame_num=1, width=WIDTH, height=HEIGHT), second, 0x31, ref=n)
    place(bench, follower, allocator)
    await push_accepted(bench, n)
    await push_accepted(bench, follower)
    await wait_error(bench)
    await bench.write("INT_STATUS", H.INT_ALL)
    await check_overflow(bench, n, 128)
    await bench.control(enable=1, abort=1)
    await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)
    status = await bench.status()
    assert status["QUEUE_LEVEL"] == 0 and not status["HALTED"], f"STATUS after the abort {status}"
    await quiet_for(bench, 1000)

    n_again = make_job(n.regs, first, 0x32)
    place(bench, n_again, allocator)
    follower_again = make_job(follower.regs, second, 0x33, ref=n_again)
    place(bench, follower_again, allocator)
    bench.dram.writes.clear()
    bench.dram.reads.clear()
    await run_jobs(bench, [n_again, follower_again])
    verify(bench, [n_again, follower_again])


@cocotb.test()
async def test_abort_mid_frame(dut):
    """ABORT while a frame runs with another queued: teardown, empty queue, no error, then a new frame"""
    bench, rng, allocator = await open_bench(dut, 230)
    running = independent(bench, allocator, 230, 0x40, frame_type=IDR)
    queued = independent(bench, allocator, 231, 0x41)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)
    while not bench.b_cycles:
        await ClockCycles(dut.clk, 16)
    await bench.control(enable=1, abort=1)
    status = await bench.status()
    bench.log.info("STATUS after the abort write: %s", status)
    assert status["ABORTING"] or (await bench.read("INT_STATUS")) & H.INT_ABORT_DONE, "ABORTING not set"
    pending = await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=200_000)
    assert not pending & (H.INT_FRAME_ERROR | H.INT_FRAME_DONE), f"INT_STATUS 0x{pending:x} after an abort"
    error = await bench.error_status()
    assert not error["VALID"], f"ERR_STATUS {error} after an abort without an error"
    status = await bench.status()
    assert status == {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}, f"STATUS {status}"
    assert bench.reads_outstanding() == 0 and bench.writes_outstanding() == 0, "bursts outstanding after abort"
    src = queued.src
    assert not [b for b in bench.dram.reads if src.luma <= b.address < src.chroma + src.stride * HEIGHT], \
        "the queued frame read its source"
    await quiet_for(bench, 1000)
    fresh = independent(bench, allocator, 232, 0x42, frame_type=IDR)
    bench.dram.reads.clear()
    bench.dram.writes.clear()
    await run_jobs(bench, [fresh])
    verify(bench, [fresh])


@cocotb.test()
async def test_abort_idle(dut):
    """ABORT while idle empties the queue and sets ABORT_DONE once"""
    bench, rng, allocator = await open_bench(dut, 240)
    await bench.control(enable=0)
    jobs = [independent(bench, allocator, 240 + i, 0x50 + i, frame_type=IDR) for i in range(2)]
    for job in jobs:
        await push_accepted(bench, job)
    assert (await bench.status())["QUEUE_LEVEL"] == 2
    await bench.write("INT_STATUS", H.INT_ALL)
    await bench.control(enable=0, abort=1)
    pending = await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)
    assert pending == H.INT_ABORT_DONE, f"INT_STATUS 0x{pending:x}"
    await ClockCycles(dut.clk, 200)
    assert await bench.read("INT_STATUS") == 0, "ABORT_DONE set twice"
    assert (await bench.status())["QUEUE_LEVEL"] == 0, "the queue was not emptied"
    await bench.control(enable=1)
    await quiet_for(bench, 2000)
    fresh = independent(bench, allocator, 243, 0x52, frame_type=IDR)
    await run_jobs(bench, [fresh])
    verify(bench, [fresh])


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset at a write beat with reads outstanding, an access in the first cycle after it, then a frame

    The reconstruction's rows are single-beat bursts and a 48x32 frame's stream bursts rarely meet
    the reads of the next MB, so the reset is taken at any write beat with a read outstanding.
    """
    bench, rng, allocator = await open_bench(dut, 250)
    running = victim(bench, allocator, 250, 0x60, qp=12)
    queued = independent(bench, allocator, 251, 0x61)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)
    outstanding = await bench.wait_mid_traffic(reads=1, inside_burst=False)
    bench.log.info("reset at a write beat with %d reads outstanding", outstanding)
    value, resp, first = await bench.reset_with_access()
    assert (value, resp) == (H.ID_VALUE, Resp.OKAY), f"first read after reset: 0x{value:08x} {Resp(resp).name}"
    assert first <= 1, f"the first read started {first} cycles after the release"
    status = await bench.status()
    assert status == {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}, f"STATUS {status}"
    assert await bench.read("DONE_STATUS") == 0 and await bench.read("INT_STATUS") == 0
    await bench.write("INT_ENABLE", H.INT_ALL)
    await bench.control(enable=1)
    await quiet_for(bench, 1000)
    fresh = independent(bench, allocator, 252, 0x62, frame_type=IDR)
    await run_jobs(bench, [fresh])
    verify(bench, [fresh])


async def fill_stream_buffer(bench, timeout=300_000):
    """Hold AW until the entropy coder waits for stream buffer room"""
    bench.hold_aw = True
    start = bench.cycle
    while await bench.read("PERF_WAIT_STREAM") == 0:
        assert bench.cycle - start < timeout, "the stream buffer did not fill with AW held"
        await ClockCycles(bench.dut.clk, 128)
    bench.log.info("stream buffer full after %d cycles with AW held", bench.cycle - start)


def pcm_frame(bench, allocator, frame_id, out_size=None):
    job = make_job(regs(frame_type=IDR, width=64, height=48, qp=0), noise(64, 48, frame_id), frame_id)
    return place(bench, job, allocator, out_size=out_size)


@cocotb.test()
async def test_overflow_buffer_full(dut):
    bench, rng, allocator = await open_bench(dut, 260)
    job = make_job(regs(frame_type=IDR, width=64, height=48, qp=0), noise(64, 48, 0x70), 0x70)
    place(bench, job, allocator, out_size=len(predict(job).stream) - 100)
    await push_accepted(bench, job)
    await fill_stream_buffer(bench)
    bench.hold_aw = False
    await wait_error(bench)
    await check_overflow(bench, job, job.out_size)


@cocotb.test()
async def test_out_slverr_buffer_full(dut):
    bench, rng, allocator = await open_bench(dut, 261)
    job = pcm_frame(bench, allocator, 0x71)
    await push_accepted(bench, job)
    await fill_stream_buffer(bench)
    bench.dram.inject(job.out_base, job.out_base + job.out_size, Resp.SLVERR, reads=False, writes=True)
    bench.hold_aw = False
    await wait_error(bench)
    error = await bench.error_status()
    assert error["STREAM"] == STREAMS["OUT"] and error["RESP"] == Resp.SLVERR, f"ERR_STATUS {error}"
    status = await bench.status()
    assert status["HALTED"] and not status["BUSY"], f"STATUS {status}"


@cocotb.test()
async def test_abort_buffer_full(dut):
    bench, rng, allocator = await open_bench(dut, 262)
    job = pcm_frame(bench, allocator, 0x72)
    await push_accepted(bench, job)
    await fill_stream_buffer(bench)
    await bench.control(enable=1, abort=1)
    await ClockCycles(dut.clk, 50)
    bench.hold_aw = False
    pending = await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=200_000)
    assert not pending & H.INT_FRAME_ERROR, f"INT_STATUS 0x{pending:x}"
    status = await bench.status()
    assert status == {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}, f"STATUS {status}"
    fresh = independent(bench, allocator, 263, 0x73, frame_type=IDR)
    bench.dram.reads.clear()
    bench.dram.writes.clear()
    await run_jobs(bench, [fresh])
    verify(bench, [fresh])
