# Encoder requests that meet in one cycle

import cocotb
from sqbtb.regs import Resp

from encmodel import IDR
from enctb import STREAMS, H, check_frame, make_job, open_bench, place, push, push_accepted
from enctb.frames import mb_rows
from enctb.scenes import regs, texture
from enctb.timing import Timing

SIZE = 16
LEAD = 24
ENABLE = H.CTRL_ENABLE


class Scene:
    """A bench without random stalls, so that a run repeats cycle for cycle, and its calibrated delays"""

    def __init__(self, bench, allocator, timing):
        self.bench = bench
        self.allocator = allocator
        self.timing = timing
        self.log = bench.log
        self.next_id = 1
        self.done_delay = None
        self.write_delay = None
        self.delays = {}

    def frame(self, width=SIZE, height=SIZE):
        frame_id = self.next_id
        self.next_id += 1
        job = make_job(regs(frame_type=IDR, width=width, height=height), texture(width, height, frame_id), frame_id)
        return place(self.bench, job, self.allocator)

    async def idle(self, interrupts):
        """Wait for the block to go idle, then clear INT_STATUS and set the interrupt enables"""
        await self.bench.wait_idle()
        await self.bench.write("INT_STATUS", H.INT_ALL)
        await self.bench.write("INT_ENABLE", interrupts)
        await self.bench.cycles(4)

    async def finish_at(self, job):
        """Hold the frame's last write response and release it LEAD cycles on; returns its cycle"""
        await self.timing.wait_until(lambda: self.timing.held_writes)
        self.timing.held_writes.clear()
        anchor = self.timing.cycle + LEAD
        self.timing.release(self.timing.b_gate, anchor)
        return anchor

    def hold_end(self, job, resp=0):
        self.timing.hold_last_write(written_bytes(job), resp)

    async def next_rise(self, after):
        return await self.timing.wait_until(lambda: self.timing.rises(after)) if not self.timing.rises(after) \
            else self.timing.rises(after)[0]

    async def write_at(self, name, value, cycle):
        """A register write that takes effect in the given cycle"""
        access = await self.timing.write(name, value, cycle - self.delays.get(name, self.write_delay))
        assert access.taken == access.issued, f"{name} write issued in {access.issued}, taken in {access.taken}"
        return access

    async def calibrate(self):
        """Cycles from a frame's last write response to FRAME_DONE, and from a write to its effect"""
        await self.idle(H.INT_FRAME_DONE)
        job = self.frame()
        self.hold_end(job)
        await push_accepted(self.bench, job)
        anchor = await self.finish_at(job)
        rise = await self.next_rise(anchor - 1)
        self.done_delay = rise - 1 - anchor
        assert 0 <= self.done_delay <= 8, f"FRAME_DONE {self.done_delay} cycles after the last write response"

        # Clear FRAME_DONE and see irq fall
        access = await self.timing.write("INT_STATUS", H.INT_FRAME_DONE, self.timing.cycle + 8)
        fall = await self.timing.wait_until(lambda: self.timing.falls(access.issued))
        self.write_delay = fall - 1 - access.taken
        assert 0 <= self.write_delay and fall <= access.answered + 1, \
            f"INT_STATUS write taken in {access.taken}, answered in {access.answered}, irq low from {fall}"
        problems = check_frame(self.bench, job, record=False)
        assert not problems, problems[0]

        # Assume that a refused push and an abort while idle set their INT_STATUS bit in the cycle of their effect
        bench, timing = self.bench, self.timing
        await self.idle(H.INT_PUSH_REFUSED)
        await bench.write("FRAME_TYPE", 3)
        access = await timing.write("PUSH", H.PUSH_GO, timing.cycle + 8)
        self.delays["PUSH"] = await self.next_rise(access.taken) - 1 - access.taken
        await bench.write("FRAME_TYPE", IDR)
        await self.idle(H.INT_ABORT_DONE)
        access = await timing.write("CTRL", ENABLE | H.CTRL_ABORT, timing.cycle + 8)
        self.delays["CTRL"] = await self.next_rise(access.taken) - 1 - access.taken
        self.delays["INT_STATUS"] = self.write_delay
        self.log.info("calibration: FRAME_DONE %d cycles after the last write response, writes take effect %s "
                      "cycles after their handshake", self.done_delay, self.delays)


def written_bytes(job):
    rows = 16 * mb_rows(job.height)
    return job.width * rows * 3 // 2 + len(job.expected.stream)


def source_reads(bench, job):
    low, high = job.src.luma, job.src.luma + job.src.stride * job.height
    return [burst for burst in bench.dram.reads if low <= burst.address < high]


async def open_scene(dut, seed):
    bench, rng, allocator = await open_bench(dut, seed, watchdog=3_000_000, r_stall=0.0, b_stall=0.0,
                                             request_stall=0.0)
    scene = Scene(bench, allocator, Timing(bench))
    await scene.calibrate()
    return scene


def check_outcomes(scene, outcomes, expected):
    problems = [f"offset {offset:+d}: {seen}, expected {expected[offset]}" for offset, seen in outcomes.items()
                if seen not in expected[offset]]
    for line in problems:
        scene.log.error("%s", line)
    assert not problems, f"{len(problems)} offsets differ, first: {problems[0]}"


async def check_frames(scene, jobs):
    problems = [line for job in jobs for line in check_frame(scene.bench, job, record=False)]
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def test_clear_meets_set(dut):
    """A write of 1 to FRAME_DONE in the cycle in which the bit is set again leaves it set"""
    scene = await open_scene(dut, 401)
    bench, timing = scene.bench, scene.timing
    outcomes = {}
    for offset in (-2, -1, 0, 1, 2):
        await scene.idle(H.INT_FRAME_DONE)
        job = scene.frame()
        scene.hold_end(job)
        await push_accepted(bench, job)
        anchor = await scene.finish_at(job)
        done = anchor + scene.done_delay
        await scene.write_at("INT_STATUS", H.INT_FRAME_DONE, done + offset)
        await bench.cycles(8)
        outcomes[offset] = "set" if await bench.read("INT_STATUS") & H.INT_FRAME_DONE else "clear"
        scene.log.info("FRAME_DONE set in cycle %d, cleared in %+d: %s", done, offset, outcomes[offset])
        await check_frames(scene, [job])
    check_outcomes(scene, outcomes, {-2: ["set"], -1: ["set"], 0: ["set"], 1: ["clear"], 2: ["clear"]})


async def take_run(scene, push_after=None):
    """A frame ends with two frames queued, and a bare push may take effect push_after cycles after its last
    write response. Returns that response's cycle, the take's cycle found from PERF_CYCLES, and the push's
    effect cycle and reason."""
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_DONE)
    running, first, second = scene.frame(), scene.frame(), scene.frame()
    scene.hold_end(running)
    for job in (running, first, second):
        await push_accepted(bench, job)
    level = (await bench.status())["QUEUE_LEVEL"]
    assert level == 2, f"QUEUE_LEVEL {level} with two frames pushed behind a running one"
    anchor = await scene.finish_at(running)
    effect = reason = None
    if push_after is not None:
        # The frame registers still hold the second frame, so an accepted push queues it again
        access = await scene.write_at("PUSH", H.PUSH_GO, anchor + push_after)
        effect = access.taken + scene.delays["PUSH"]
        reason = H.PUSH_REASON(await bench.read("PUSH_STATUS"))

    # Keep the second frame queued, so that the first one's counters hold after it completes
    await timing.wait_until(lambda: timing.rises(anchor))
    await bench.write("INT_STATUS", H.INT_FRAME_DONE)
    await bench.control(enable=0)
    rise = await scene.next_rise(timing.cycle)
    take = rise - 1 - await bench.read("PERF_CYCLES")
    await bench.control(enable=1)
    await bench.wait_idle()
    await bench.cycles(100)
    await bench.wait_idle()
    await check_frames(scene, [running, first, second])
    return anchor, take, effect, reason


@cocotb.test()
async def test_push_meets_take(dut):
    """A push in the cycle of a take sees the queue before the take, so it is refused FULL"""
    scene = await open_scene(dut, 402)
    anchor, take, _, _ = await take_run(scene)
    lag = take - anchor
    scene.log.info("the next frame is taken %d cycles after the last write response", lag)
    outcomes = {}
    for offset in (-2, -1, 0, 1, 2):
        anchor, take, effect, reason = await take_run(scene, lag + offset)
        seen = "FULL" if reason == H.PUSH_FULL else ("accepted" if reason == 0 else f"reason {reason}")
        outcomes[effect - take] = seen
        scene.log.info("push in cycle %d, take in %d: %s", effect, take, seen)
    expected = {offset: ["FULL"] if offset <= 0 else ["accepted"] for offset in outcomes}
    check_outcomes(scene, outcomes, expected)
    assert 0 in outcomes, f"no push met the take: offsets {sorted(outcomes)}"


@cocotb.test()
async def test_error_on_last_write_response(dut):
    """An error on a frame's last write response fails it; FRAME_ERROR and HALTED are set in that cycle"""
    scene = await open_scene(dut, 403)
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_DONE | H.INT_FRAME_ERROR)
    before = await bench.done_record()
    job = scene.frame()
    scene.hold_end(job, Resp.SLVERR)
    await push_accepted(bench, job)
    anchor = await scene.finish_at(job)
    rise = await scene.next_rise(anchor - 1)
    pending = await bench.read("INT_STATUS")
    error = await bench.error_status()
    status = await bench.status()
    scene.log.info("error response in cycle %d, irq from %d, INT_STATUS 0x%x, ERR_STATUS %s, ERR_MB %d, STATUS %s",
                   anchor, rise, pending, error, H.ERR_MB_ADDR(await bench.read("ERR_MB")), status)
    assert pending == H.INT_FRAME_ERROR, f"INT_STATUS 0x{pending:x}, expected FRAME_ERROR alone"
    assert error["STREAM"] in (STREAMS["REC"], STREAMS["OUT"]) and error["RESP"] == Resp.SLVERR \
        and error["VALID"] and not error["OVERFLOW"], f"ERR_STATUS {error}"
    assert status["HALTED"] and not status["BUSY"], f"STATUS {status}"
    assert await bench.done_record() == before, "the failed frame changed the done record"
    assert rise == anchor + 1, f"FRAME_ERROR seen from cycle {rise}, the response came in cycle {anchor}"
    await bench.control(enable=1, abort=1)
    await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)


@cocotb.test()
async def test_read_and_write_errors_in_one_cycle(dut):
    """An R and a B error response in one cycle: the read's stream is captured"""
    scene = await open_scene(dut, 404)
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_ERROR)
    job = scene.frame(48, 64)
    stride = job.src.stride
    bench.dram.inject(job.src.luma + 32 * stride, job.src.luma + 48 * stride, Resp.SLVERR, reads=True, count=1)
    rec_row = (job.rec.luma, job.rec.luma + 16 * job.rec.stride)
    timing.hold_write(lambda burst, written: rec_row[0] <= burst.address < rec_row[1], Resp.DECERR)
    timing.pair_errors = True
    await push_accepted(bench, job)
    rise = await scene.next_rise(timing.cycle)
    error = await bench.error_status()
    r_cycles = [cycle for cycle, _ in timing.r_errors]
    b_cycles = [cycle for cycle, resp in timing.b_responses if resp]
    scene.log.info("R errors in cycles %s, B errors in %s, FRAME_ERROR from %d, ERR_STATUS %s", r_cycles[:2],
                   b_cycles, rise, error)
    assert r_cycles and b_cycles and r_cycles[0] == b_cycles[0], "the two error responses did not meet"
    assert error["STREAM"] == STREAMS["SRC"] and error["RESP"] == Resp.SLVERR, f"ERR_STATUS {error}"
    await bench.control(enable=1, abort=1)
    await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)


def rec_rows_written(bench, job, row):
    """Whether every REC luma byte of an MB row has been written"""
    low = job.rec.luma + 16 * row * job.rec.stride
    high = low + 16 * job.rec.stride
    written = sum(bin(strobes).count("1") for burst in bench.dram.writes if low <= burst.address < high
                  for strobes in burst.strobes)
    return written == 16 * job.width


async def wait_at_row(scene, job, row, hold=4000):
    """Hold the source read of an MB row until the row before is coded and mode decision waits"""
    bench, timing = scene.bench, scene.timing
    stride = job.src.stride
    bench.dram.inject(job.src.luma + 16 * row * stride, job.src.luma + 16 * (row + 1) * stride, Resp.SLVERR,
                      reads=True, count=1)
    timing.r_gate.errors_held = True
    await timing.wait_until(timing.r_gate.error_waits)
    await bench.cycles(hold)
    first = await bench.read("PERF_WAIT_FETCH")
    await bench.cycles(100)
    second = await bench.read("PERF_WAIT_FETCH")
    assert second > first, f"mode decision does not wait for its data (PERF_WAIT_FETCH {first}, {second})"
    assert rec_rows_written(bench, job, row - 1), f"MB row {row - 1} is not in REC while mode decision waits"


@cocotb.test()
async def test_err_mb_on_read_error(dut):
    """A read error that arrives while mode decision waits at an MB row names that row's first MB"""
    scene = await open_scene(dut, 405)
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_ERROR)
    job = scene.frame(48, 64)
    await push_accepted(bench, job)
    await wait_at_row(scene, job, 2)
    timing.release(timing.r_gate, timing.cycle + 2)
    await scene.next_rise(timing.cycle)
    error = await bench.error_status()
    err_mb = H.ERR_MB_ADDR(await bench.read("ERR_MB"))
    scene.log.info("SRC error at MB row 2: ERR_STATUS %s, ERR_MB %d", error, err_mb)
    assert error["STREAM"] == STREAMS["SRC"], f"ERR_STATUS {error}"
    assert err_mb == 6, f"ERR_MB {err_mb}, mode decision waited at MB 6"
    await bench.control(enable=1, abort=1)
    await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)


@cocotb.test()
async def test_err_mb_on_write_error(dut):
    """A write error that arrives while mode decision waits at an MB row names that row's first MB"""
    scene = await open_scene(dut, 406)
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_ERROR)
    job = scene.frame(48, 64)
    low, high = job.rec.luma + 16 * job.rec.stride, job.rec.luma + 32 * job.rec.stride
    row_bytes = []

    # Pick the write that completes MB row 1 in REC, so that no later write waits behind its response
    def completes_row(burst, written):
        if low <= burst.address < high:
            row_bytes.append(sum(bin(strobes).count("1") for strobes in burst.strobes))
        return sum(row_bytes) == 16 * job.width

    timing.hold_write(completes_row, Resp.SLVERR)
    await push_accepted(bench, job)
    await wait_at_row(scene, job, 2)
    assert timing.held_writes, "no REC write of MB row 1 was held"

    # Send the write error first; the held reads then complete, with their error, during the teardown
    timing.release(timing.b_gate, timing.cycle + 2)
    timing.release(timing.r_gate, timing.cycle + 50)
    await scene.next_rise(timing.cycle)
    error = await bench.error_status()
    err_mb = H.ERR_MB_ADDR(await bench.read("ERR_MB"))
    scene.log.info("REC error while waiting at MB row 2: ERR_STATUS %s, ERR_MB %d", error, err_mb)
    assert error["STREAM"] == STREAMS["REC"], f"ERR_STATUS {error}"
    assert err_mb == 6, f"ERR_MB {err_mb}, mode decision waited at MB 6"
    await bench.wait_idle()
    await bench.control(enable=1, abort=1)
    await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)


async def failed_frame(scene, queued=False):
    """A frame whose last write response is an error, sent LEAD cycles after it is held"""
    bench = scene.bench
    job = scene.frame()
    scene.hold_end(job, Resp.SLVERR)
    await push_accepted(bench, job)
    behind = None
    if queued:
        behind = scene.frame()
        await push_accepted(bench, behind)
    anchor = await scene.finish_at(job)
    return job, behind, anchor


async def recover(scene):
    """Abort whatever is left and wait for the block to go idle"""
    await scene.bench.control(enable=1, abort=1)
    await scene.bench.wait_interrupt(H.INT_ABORT_DONE, timeout=20_000)
    await scene.bench.wait_idle()


@cocotb.test()
async def test_push_while_halted(dut):
    """A push while HALTED is accepted as usual, and the frame waits for RESUME"""
    scene = await open_scene(dut, 407)
    bench = scene.bench
    await scene.idle(H.INT_FRAME_ERROR)
    await failed_frame(scene)
    await bench.wait_interrupt(H.INT_FRAME_ERROR, timeout=20_000)
    job = scene.frame()
    await push_accepted(bench, job)
    reads = len(bench.dram.reads)
    await bench.cycles(2000)
    status = await bench.status()
    assert status == {"BUSY": False, "HALTED": True, "ABORTING": False, "QUEUE_LEVEL": 1}, f"STATUS {status}"
    assert len(bench.dram.reads) == reads, "the frame pushed while halted started before RESUME"
    await bench.write("INT_ENABLE", H.INT_FRAME_DONE)
    await bench.control(enable=1, resume=1)
    await bench.wait_interrupt(H.INT_FRAME_DONE, timeout=20_000)
    await check_frames(scene, [job])


@cocotb.test()
async def test_resume_meets_halt(dut):
    """RESUME in the cycle in which HALTED is set is ignored; one cycle later it resumes"""
    scene = await open_scene(dut, 408)
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_ERROR)
    _, _, anchor = await failed_frame(scene)
    halt_delay = await scene.next_rise(anchor - 1) - 1 - anchor
    scene.log.info("HALTED and FRAME_ERROR are set %d cycles after the failing response", halt_delay)
    await recover(scene)
    outcomes = {}
    for offset in (-1, 0, 1, 2):
        await scene.idle(H.INT_FRAME_ERROR)
        _, _, anchor = await failed_frame(scene)
        await scene.write_at("CTRL", ENABLE | H.CTRL_RESUME, anchor + halt_delay + offset)
        await bench.cycles(20)
        outcomes[offset] = "halted" if (await bench.status())["HALTED"] else "resumed"
        scene.log.info("RESUME %+d cycles from the halt: %s", offset, outcomes[offset])
        await recover(scene)
    check_outcomes(scene, outcomes, {-1: ["halted"], 0: ["halted"], 1: ["resumed"], 2: ["resumed"]})


async def abort_error_run(scene, offset, interrupts):
    """A failing last write response with a frame queued, and an abort offset cycles from the response"""
    bench = scene.bench
    await scene.idle(interrupts)
    job, behind, anchor = await failed_frame(scene, queued=True)
    await scene.write_at("CTRL", ENABLE | H.CTRL_ABORT, anchor + offset)
    await bench.wait_idle()
    await bench.cycles(200)
    rises = scene.timing.rises(anchor - 10)
    pending = await bench.read("INT_STATUS")
    status = await bench.status()
    error = await bench.error_status()
    return rises[0] - anchor if rises else None, pending, status, error, source_reads(bench, behind)


@cocotb.test()
async def test_abort_meets_error(dut):
    """ABORT at a burst error or in its teardown: ERR_STATUS, FRAME_ERROR and ABORT_DONE in one cycle, not halted"""
    scene = await open_scene(dut, 409)
    problems = []
    for offset in (-3, 0, 2):
        error_rise, pending, status, error, reads = await abort_error_run(scene, offset, H.INT_FRAME_ERROR)
        abort_rise, _, _, _, _ = await abort_error_run(scene, offset, H.INT_ABORT_DONE)
        scene.log.info("ABORT %+d cycles from the error: FRAME_ERROR from %s, ABORT_DONE from %s, INT_STATUS 0x%x, "
                       "STATUS %s, ERR_STATUS %s", offset, error_rise, abort_rise, pending, status, error)
        if error_rise is None or error_rise != abort_rise:
            problems.append(f"offset {offset:+d}: FRAME_ERROR from {error_rise}, ABORT_DONE from {abort_rise} "
                            "cycles after the error")
        if pending != H.INT_FRAME_ERROR | H.INT_ABORT_DONE:
            problems.append(f"offset {offset:+d}: INT_STATUS 0x{pending:x}")
        if status != {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}:
            problems.append(f"offset {offset:+d}: STATUS {status}")
        if not error["VALID"] or error["RESP"] != Resp.SLVERR or reads:
            problems.append(f"offset {offset:+d}: ERR_STATUS {error}, {len(reads)} reads of the queued frame")
    for line in problems:
        scene.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def test_abort_meets_completion(dut):
    """ABORT in the cycle a frame completes: the frame completes, the queue is emptied, ABORT_DONE is set"""
    scene = await open_scene(dut, 410)
    bench = scene.bench
    outcomes = {}
    for offset in (-1, 0, 1):
        await scene.idle(H.INT_ABORT_DONE)
        count = H.DONE_COUNT(await bench.read("DONE_STATUS"))
        job, behind = scene.frame(), scene.frame()
        scene.hold_end(job)
        await push_accepted(bench, job)
        await push_accepted(bench, behind)
        anchor = await scene.finish_at(job)
        await scene.write_at("CTRL", ENABLE | H.CTRL_ABORT, anchor + scene.done_delay + offset)
        await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=20_000, clear=False)
        await bench.wait_idle()
        await bench.cycles(200)
        pending = await bench.read("INT_STATUS")
        status = await bench.status()
        completed = H.DONE_COUNT(await bench.read("DONE_STATUS")) - count
        started = bool(source_reads(bench, behind))
        outcomes[offset] = ("completed" if completed == 1 and pending & H.INT_FRAME_DONE else
                            "aborted" if completed == 0 and not pending & H.INT_FRAME_DONE else
                            f"{completed} completed, INT_STATUS 0x{pending:x}")
        outcomes[offset] += ", next started" if started else ", next emptied"
        scene.log.info("ABORT %+d cycles from the completion: %s, STATUS %s", offset, outcomes[offset], status)
        assert status == {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}, f"STATUS {status}"
        assert not pending & H.INT_FRAME_ERROR, f"INT_STATUS 0x{pending:x}"
        if completed:
            record = await bench.done_record()
            job.done = record
            await check_frames(scene, [job])
            assert H.DONE_FRAME_ID(record["DONE_STATUS"]) == job.frame_id, f"done record {record}"
    check_outcomes(scene, outcomes, {
        -1: ["aborted, next emptied"],
        0: ["completed, next emptied"],
        1: ["completed, next emptied", "completed, next started"],
    })


@cocotb.test()
async def test_push_meets_abort_done(dut):
    """A push while ABORTING is accepted, and emptied when it comes up to the cycle the abort completes"""
    scene = await open_scene(dut, 411)
    bench, timing = scene.bench, scene.timing

    async def run(offset=None, lag=None):
        await scene.idle(H.INT_ABORT_DONE)
        await bench.control(enable=1)
        job, behind = scene.frame(), scene.frame()
        scene.hold_end(job)
        await push_accepted(bench, job)
        await push_accepted(bench, behind)
        await timing.wait_until(lambda: timing.held_writes)
        timing.held_writes.clear()
        await bench.control(enable=0, abort=1)
        anchor = timing.cycle + LEAD
        timing.release(timing.b_gate, anchor)
        reason = None
        if offset is not None:
            await scene.write_at("PUSH", H.PUSH_GO, anchor + lag + offset)
            reason = H.PUSH_REASON(await bench.read("PUSH_STATUS"))
        rise = await scene.next_rise(anchor - 1)
        await bench.cycles(50)
        level = (await bench.status())["QUEUE_LEVEL"]
        await bench.control(enable=0, abort=1)
        await bench.wait_idle()
        return rise - 1 - anchor, reason, level

    lag, _, _ = await run()
    scene.log.info("ABORT_DONE is set %d cycles after the held write response", lag)
    outcomes = {}
    for offset in (-2, -1, 0, 1, 2):
        _, reason, level = await run(offset, lag)
        outcomes[offset] = f"{'accepted' if reason == 0 else f'reason {reason}'}, level {level}"
        scene.log.info("push %+d cycles from ABORT_DONE: %s", offset, outcomes[offset])
    check_outcomes(scene, outcomes, {-2: ["accepted, level 0"], -1: ["accepted, level 0"], 0: ["accepted, level 0"],
                                     1: ["accepted, level 1"], 2: ["accepted, level 1"]})


@cocotb.test()
async def test_enable_clear_meets_take(dut):
    """Clearing ENABLE in the cycle of a take: the frame is taken or stays queued, and runs either way"""
    scene = await open_scene(dut, 412)
    bench = scene.bench
    outcomes = {}
    for offset in (-2, 0, 2):
        await scene.idle(H.INT_FRAME_DONE)
        job, behind = scene.frame(), scene.frame()
        scene.hold_end(job)
        await push_accepted(bench, job)
        await push_accepted(bench, behind)
        anchor = await scene.finish_at(job)
        await scene.write_at("CTRL", 0, anchor + scene.done_delay + offset)
        await bench.cycles(300)
        status = await bench.status()
        outcomes[offset] = "queued" if status["QUEUE_LEVEL"] == 1 and not source_reads(bench, behind) else "taken"
        scene.log.info("ENABLE cleared %+d cycles from the completion: %s, STATUS %s", offset, outcomes[offset],
                       status)
        await bench.control(enable=1)
        await bench.wait_idle()
        await bench.cycles(100)
        await check_frames(scene, [job, behind])
    check_outcomes(scene, outcomes, {-2: ["queued"], 0: ["queued", "taken"], 2: ["taken"]})


@cocotb.test()
async def test_abort_with_resume_and_abort_while_aborting(dut):
    """ABORT with RESUME while halted: the abort wins; a second ABORT while ABORTING sets ABORT_DONE once"""
    scene = await open_scene(dut, 413)
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_ERROR)
    await failed_frame(scene, queued=True)
    await bench.wait_interrupt(H.INT_FRAME_ERROR, timeout=20_000)
    await bench.control(enable=1, abort=1, resume=1)
    await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=20_000)
    status = await bench.status()
    assert status == {"BUSY": False, "HALTED": False, "ABORTING": False, "QUEUE_LEVEL": 0}, f"STATUS {status}"

    # Keep the teardown open on a held write response while a second ABORT comes
    await scene.idle(H.INT_ABORT_DONE)
    job = scene.frame()
    scene.hold_end(job)
    await push_accepted(bench, job)
    await timing.wait_until(lambda: timing.held_writes)
    await bench.control(enable=1, abort=1)
    aborting = (await bench.status())["ABORTING"]
    await bench.control(enable=1, abort=1)
    timing.release(timing.b_gate, timing.cycle + LEAD)
    first = await scene.next_rise(timing.cycle)
    await bench.write("INT_STATUS", H.INT_ALL)
    await bench.cycles(1000)
    again = timing.rises(first)
    scene.log.info("ABORTING %s at the second ABORT, ABORT_DONE from cycle %d, set again in %s", aborting, first,
                   again)
    assert aborting, "the teardown had ended before the second ABORT"
    assert not again and await bench.read("INT_STATUS") == 0, "ABORT_DONE was set twice"


@cocotb.test()
async def test_reads_meet_writes(dut):
    """Done record reads around its write, live counters, and a push right after a frame register write"""
    scene = await open_scene(dut, 414)
    bench, timing = scene.bench, scene.timing
    await scene.idle(H.INT_FRAME_DONE)
    old = await bench.read("DONE_BYTES")
    seen = {}
    for offset in range(-4, 5):
        job = make_job(regs(frame_type=IDR, width=32, height=16), texture(32, 16, 500 + offset), 0x100 + offset)
        place(bench, job, scene.allocator)
        scene.hold_end(job)
        await push_accepted(bench, job)

        # Two live reads of PERF_CYCLES, taken a known number of cycles apart
        first = await timing.read("PERF_CYCLES", timing.cycle + 4)
        second = await timing.read("PERF_CYCLES", first.answered + 40)
        assert second.value - first.value == second.taken - first.taken, \
            f"PERF_CYCLES {first.value} then {second.value}, read {second.taken - first.taken} cycles apart"
        anchor = await scene.finish_at(job)
        access = await timing.read("DONE_BYTES", anchor + scene.done_delay + offset)
        new = len(job.expected.stream)
        seen[offset] = "old" if access.value == old else ("new" if access.value == new else f"{access.value}")
        await bench.wait_interrupt(H.INT_FRAME_DONE, timeout=20_000)
        await check_frames(scene, [job])
        old = new
    scene.log.info("DONE_BYTES read around its write: %s", seen)
    order = [seen[offset] for offset in sorted(seen)]
    assert set(order) <= {"old", "new"}, f"DONE_BYTES read neither value: {seen}"
    assert order == sorted(order, key=lambda value: value == "new"), f"DONE_BYTES went back to the old value: {seen}"

    # Push in the first free cycle after a FRAME_ID write's response
    await bench.control(enable=0)
    job = scene.frame()
    await push(bench, job)
    write = await timing.write("FRAME_ID", 0x7E57, timing.cycle + 4)
    await timing.write("PUSH", H.PUSH_GO, write.answered + 2)
    pushed = H.PUSH_FRAME_ID(await bench.read("PUSH_STATUS"))
    assert pushed == 0x7E57, f"the push took FRAME_ID 0x{pushed:x}, written 0x7E57 just before"
    await bench.control(enable=0, abort=1)
    await bench.wait_idle()
