# HDR block bus errors, abort and reset

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from sqbtb.regs import Resp

from hdrmodel import natural_scene, run_frame
from hdrtb import Interrupt, Stream, inject, make_value, predict
from hdrtb.frames import read_output
from hdrtb.monitor import ErrorMeeting, b_hold, w_hold
from hdrtb.regs import REGISTERS
from hdrtb.steps import (land_at_completion, load_curves, never_ran, new_job, open_bench, push_accepted, record_untouched, verify,
                         wait_idle, wait_interrupt)

ENABLE = make_value("CTRL", ENABLE=1)
ABORT = make_value("CTRL", ENABLE=1, ABORT=1)
RESUME = make_value("CTRL", ENABLE=1, RESUME=1)
QUIET = 1500

# A write burst may already be on its way when the error response arrives
REACTION = 4

RESET_STATE = {"CTRL": 0, "STATUS": 0, "INT_STATUS": 0, "PUSH_STATUS": 0, "ERR_STATUS": 0, "DONE_STATUS": 0,
               "FRAME_WIDTH": 0, "FRAME_HEIGHT": 0, "FRAME_MODE": 0, "FRAME_ID": 0, "E0_BASE": 0,
               "OUT_BASE": 0, "STATS_BASE": 0, "E1_RATIO": 0x100, "BLACK_R": 0, "SAT_LEVEL": 0xFFF,
               "SIGMA_K": 0x20}


async def check_halted(bench, monitor, job, stream, resp, queued_level):
    """State after an error teardown, read once FRAME_ERROR is set"""
    errors = await bench.fields("ERR_STATUS")
    expected = {"STREAM": int(stream), "RESP": resp, "VALID": 1, "FRAME_ID": job.frame.frame_id}
    assert errors == expected, f"ERR_STATUS {errors}, expected {expected}"
    state = await bench.fields("STATUS")
    assert state == {"BUSY": 0, "HALTED": 1, "ABORTING": 0, "QUEUE_LEVEL": queued_level}, f"STATUS {state}"
    pending = await bench.read("INT_STATUS")
    assert pending == Interrupt.FRAME_ERROR, f"INT_STATUS 0x{pending:x} after the error"
    assert (await bench.fields("DONE_STATUS"))["COUNT"] == 0, "the failed frame counted as done"
    assert record_untouched(bench, job), "the failed frame wrote its statistics record"

    # Every burst had finished when FRAME_ERROR rose
    assert monitor.irq_rises, "irq never rose for FRAME_ERROR"
    problems = monitor.settled_at(monitor.irq_rises[-1])
    assert not problems, f"FRAME_ERROR set with bursts outstanding: {problems}"

    # No write burst after the error, and none of any kind while halted
    error_cycle = monitor.first_error()
    assert error_cycle is not None, "no error response seen on the memory port"
    late = [cycle for cycle in monitor.aw_requests if cycle > error_cycle + REACTION]
    assert not late, f"write bursts requested {[c - error_cycle for c in late]} cycles after the error"
    bench.log.info("error at cycle %d, %d reads requested after it, FRAME_ERROR at %d", error_cycle,
                   sum(1 for c in monitor.ar_requests if c > error_cycle), monitor.irq_rises[-1])
    mark = monitor.cycle
    await ClockCycles(bench.dut.clk, QUIET)
    assert not [c for c in monitor.ar_requests + monitor.aw_requests if c > mark], "memory traffic while halted"


async def error_then(dut, seed, stream, resp, then):
    """A bus error in mid-frame with a frame queued, then RESUME or ABORT"""
    bench, monitor, rng, allocator = await open_bench(dut, seed, interrupts=Interrupt.FRAME_ERROR,
                                                      watchdog=600_000)
    frame_id = 0x3000 + 0x10 * seed
    scene = natural_scene(12, 48, rng)
    failing = new_job(bench, rng, allocator, 48, 12, exposures=3, ref_enable=True, cfa=seed % 4, frame_id=frame_id,
                      radiance=scene)
    resume = then == "resume"
    queued = new_job(bench, rng, allocator, 32, 8, exposures=2, cfa=seed % 4, frame_id=frame_id + 1,
                     ref_enable=resume, radiance=scene[:8, :32],
                     ref_buffer=failing.place.streams["OUT"] if resume else None)
    following = new_job(bench, rng, allocator, 40, 10, exposures=3, ref_enable=True, cfa=2, frame_id=frame_id + 2)
    await load_curves(bench, [failing])
    await bench.program_globals(failing.globals_)

    name = Stream(stream).name
    if name == "STATS":
        rule = inject(bench, failing, "STATS", resp)
    else:
        rule = inject(bench, failing, name, resp, first_row=failing.frame.height // 2, rows=1)
    bench.log.info("%s on %s of frame %#x", Resp(resp).name, name, frame_id)
    await push_accepted(bench, failing)
    await push_accepted(bench, queued)
    await wait_interrupt(bench, Interrupt.FRAME_ERROR)
    assert rule.hits > 0, "the error range was never hit"
    await check_halted(bench, monitor, failing, stream, resp, queued_level=1)
    problems = never_ran(bench, monitor, queued)
    assert not problems, problems
    if name == "STATS":
        verify_rows_only(bench, failing)
    bench.dram.clear_errors()
    await bench.write("INT_STATUS", 0xF)

    if resume:
        bench.log.info("RESUME runs the queued frame on the failed frame's output as it is in memory")
        unrelated = run_frame(queued.frame, queued.globals_, queued.curves, *queued.raws, ref=queued.ref).out
        queued.ref = read_output(bench, failing)
        predict(queued)
        assert not np.array_equal(unrelated, queued.expected.out), "the reference changes nothing on this frame"
        await bench.write("CTRL", RESUME)
        done = await bench.wait_frames(1)
        assert done["FRAME_ID"] == queued.frame.frame_id
        state = await bench.fields("STATUS")
        assert state["HALTED"] == 0 and state["QUEUE_LEVEL"] == 0, f"after RESUME: {state}"
        assert (await bench.fields("ERR_STATUS"))["FRAME_ID"] == frame_id, "ERR_STATUS lost the failed frame"
        verify(bench, [queued])
        return

    bench.log.info("ABORT empties the queue")
    mark = monitor.cycle
    await bench.write("CTRL", ABORT)
    pending = await wait_interrupt(bench, Interrupt.ABORT_DONE, timeout=5000)
    assert pending == Interrupt.ABORT_DONE, f"INT_STATUS 0x{pending:x} after the abort"
    state = await bench.fields("STATUS")
    assert state == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"after ABORT: {state}"
    await bench.write("INT_STATUS", 0xF)
    await ClockCycles(dut.clk, QUIET)
    problems = never_ran(bench, monitor, queued, after=mark)
    assert not problems, problems
    await push_accepted(bench, following)
    done = await bench.wait_frames(1)
    assert done["FRAME_ID"] == following.frame.frame_id
    verify(bench, [following])


def verify_rows_only(bench, job):
    """The output rows of a frame that failed on its record are complete"""
    seen = read_output(bench, job)
    wrong = (seen != job.expected.out).sum()
    assert wrong == 0, f"{wrong} output pixels differ in a frame that failed only on its record"


@cocotb.test()
async def test_e0_slverr_resume(dut):
    await error_then(dut, 1, Stream.E0, Resp.SLVERR, "resume")


@cocotb.test()
async def test_e0_decerr_abort(dut):
    await error_then(dut, 2, Stream.E0, Resp.DECERR, "abort")


@cocotb.test()
async def test_e1_decerr_resume(dut):
    await error_then(dut, 3, Stream.E1, Resp.DECERR, "resume")


@cocotb.test()
async def test_e1_slverr_abort(dut):
    await error_then(dut, 4, Stream.E1, Resp.SLVERR, "abort")


@cocotb.test()
async def test_e2_slverr_resume(dut):
    await error_then(dut, 5, Stream.E2, Resp.SLVERR, "resume")


@cocotb.test()
async def test_e2_decerr_abort(dut):
    await error_then(dut, 6, Stream.E2, Resp.DECERR, "abort")


@cocotb.test()
async def test_ref_decerr_resume(dut):
    await error_then(dut, 7, Stream.REF, Resp.DECERR, "resume")


@cocotb.test()
async def test_ref_slverr_abort(dut):
    await error_then(dut, 8, Stream.REF, Resp.SLVERR, "abort")


@cocotb.test()
async def test_out_slverr_resume(dut):
    await error_then(dut, 9, Stream.OUT, Resp.SLVERR, "resume")


@cocotb.test()
async def test_out_decerr_abort(dut):
    await error_then(dut, 10, Stream.OUT, Resp.DECERR, "abort")


@cocotb.test()
async def test_stats_decerr_resume(dut):
    await error_then(dut, 11, Stream.STATS, Resp.DECERR, "resume")


@cocotb.test()
async def test_stats_slverr_abort(dut):
    await error_then(dut, 12, Stream.STATS, Resp.SLVERR, "abort")


async def errors_meet(dut, seed, stream, read_resp, write_resp):
    """An R error and a B error taken in one cycle: the read stream is captured, then RESUME"""
    bench, monitor, rng, allocator = await open_bench(dut, seed, interrupts=Interrupt.FRAME_ERROR,
                                                      watchdog=600_000)
    frame_id = 0x4300 + 0x10 * seed
    scene = natural_scene(16, 48, rng)
    failing = new_job(bench, rng, allocator, 48, 16, exposures=3, ref_enable=True, cfa=seed % 4, frame_id=frame_id,
                      radiance=scene)
    queued = new_job(bench, rng, allocator, 32, 8, exposures=2, cfa=seed % 4, frame_id=frame_id + 1,
                     ref_enable=True, radiance=scene[:8, :32], ref_buffer=failing.place.streams["OUT"])
    await load_curves(bench, [failing])
    await bench.program_globals(failing.globals_)

    # The read error lies rows ahead of the write error, so the rows before it keep the output going
    # while the error beat waits
    name = Stream(stream).name
    read_rule = inject(bench, failing, name, read_resp, first_row=12, rows=1, count=1)
    write_rule = inject(bench, failing, "OUT", write_resp, first_row=3, rows=1, count=1)
    meeting = ErrorMeeting(bench, monitor)
    bench.log.info("%s on %s row 12 meets %s on OUT row 3", Resp(read_resp).name, name, Resp(write_resp).name)
    await push_accepted(bench, failing)
    await push_accepted(bench, queued)
    await wait_interrupt(bench, Interrupt.FRAME_ERROR)
    assert read_rule.hits == 1 and write_rule.hits == 1, f"error bursts: {read_rule.hits} read, {write_rule.hits} write"
    assert meeting.released is not None, "the two errors never waited together"

    # Both errors were taken in one cycle, and nothing failed before them
    write_errors = [cycle for cycle, resp in zip(monitor.b, monitor.b_resp) if resp]
    both = sorted(set(monitor.r_errors) & set(write_errors))
    assert both, f"no cycle with both errors (R at {monitor.r_errors[:3]}, B at {write_errors[:3]})"
    assert monitor.first_error() == both[0], f"an error came before the meeting at cycle {both[0]}"
    bench.log.info("R %s and B %s taken in cycle %d", Resp(read_resp).name, Resp(write_resp).name, both[0])

    # The lower stream number is captured, with its response
    await check_halted(bench, monitor, failing, stream, read_resp, queued_level=1)
    assert str(dut.irq.value) == "1", "irq low while FRAME_ERROR is set and enabled"
    problems = never_ran(bench, monitor, queued)
    assert not problems, problems
    bench.dram.clear_errors()
    await bench.write("INT_STATUS", 0xF)
    assert str(dut.irq.value) == "0", "irq still high after INT_STATUS was cleared"

    bench.log.info("RESUME runs the queued frame on the failed frame's output as it is in memory")
    queued.ref = read_output(bench, failing)
    predict(queued)
    await bench.write("CTRL", RESUME)
    done = await bench.wait_frames(1)
    assert done["FRAME_ID"] == queued.frame.frame_id
    state = await bench.fields("STATUS")
    assert state["HALTED"] == 0 and state["QUEUE_LEVEL"] == 0, f"after RESUME: {state}"
    errors = await bench.fields("ERR_STATUS")
    expected = {"STREAM": int(stream), "RESP": int(read_resp), "VALID": 1, "FRAME_ID": frame_id}
    assert errors == expected, f"ERR_STATUS {errors} after RESUME, expected {expected}"
    verify(bench, [queued])


@cocotb.test()
async def test_read_slverr_meets_write_decerr(dut):
    await errors_meet(dut, 19, Stream.E0, Resp.SLVERR, Resp.DECERR)


@cocotb.test()
async def test_read_decerr_meets_write_slverr(dut):
    await errors_meet(dut, 20, Stream.REF, Resp.DECERR, Resp.SLVERR)


@cocotb.test()
async def test_abort_mid_frame(dut):
    """ABORT while a frame runs: ABORTING, ABORT_DONE, queue emptied, no record, block idle"""
    bench, monitor, rng, allocator = await open_bench(dut, 13, interrupts=Interrupt.ABORT_DONE, watchdog=600_000)
    running = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, frame_id=0x3D01)
    queued = new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x3D02)
    following = new_job(bench, rng, allocator, 48, 8, exposures=3, ref_enable=True, cfa=3, frame_id=0x3D03)
    await load_curves(bench, [running])
    await bench.program_globals(running.globals_)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)

    # Abort with reads outstanding after some output rows
    await monitor.until(lambda m: len(m.aw) >= 3 and m.reads_outstanding() >= 2, timeout=100_000,
                        what="output bursts with reads outstanding")
    bench.log.info("ABORT with %d reads and %d writes outstanding", monitor.reads_outstanding(),
                   monitor.writes_outstanding())
    await bench.write("CTRL", ABORT)
    abort_cycle = monitor.lite_aw[-1][0]

    # A push while ABORTING is accepted and then emptied with the queue
    await bench.write("PUSH", 1)
    state = await bench.fields("STATUS")
    assert state["ABORTING"] == 1 and state["BUSY"] == 1, f"STATUS after ABORT and a push: {state}"
    status = await bench.fields("PUSH_STATUS")
    assert status == {"REASON": 0, "FRAME_ID": queued.frame.frame_id}, f"push while ABORTING: {status}"
    assert state["QUEUE_LEVEL"] == 2, f"queue level {state['QUEUE_LEVEL']} after a push while ABORTING"
    pending = await wait_interrupt(bench, Interrupt.ABORT_DONE, timeout=5000)
    assert pending == Interrupt.ABORT_DONE, f"INT_STATUS 0x{pending:x} after the abort"
    problems = monitor.settled_at(monitor.irq_rises[-1])
    assert not problems, f"ABORT_DONE set with bursts outstanding: {problems}"
    late = [cycle - abort_cycle for cycle in monitor.aw_requests if cycle > abort_cycle + REACTION]
    assert not late, f"write bursts requested {late} cycles after the abort"

    state = await bench.fields("STATUS")
    assert state == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"after ABORT_DONE: {state}"
    assert await bench.read("ERR_STATUS") == 0, "an abort wrote ERR_STATUS"
    assert (await bench.fields("DONE_STATUS"))["COUNT"] == 0
    assert record_untouched(bench, running), "the aborted frame wrote its statistics record"
    await bench.write("INT_STATUS", 0xF)
    mark = monitor.cycle
    await ClockCycles(dut.clk, QUIET)
    assert not [c for c in monitor.ar_requests + monitor.aw_requests if c > mark], "memory traffic after the abort"
    problems = never_ran(bench, monitor, queued)
    assert not problems, problems

    await push_accepted(bench, following)
    done = await bench.wait_frames(1)
    assert done["FRAME_ID"] == following.frame.frame_id
    verify(bench, [following])


@cocotb.test()
async def test_abort_idle(dut):
    """ABORT while idle empties the queue and sets ABORT_DONE"""
    bench, monitor, rng, allocator = await open_bench(dut, 14, watchdog=300_000)
    await bench.write("CTRL", 0)
    held = [new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x3E01),
            new_job(bench, rng, allocator, 16, 8, exposures=2, frame_id=0x3E02)]
    following = new_job(bench, rng, allocator, 24, 8, exposures=2, ref_enable=True, frame_id=0x3E03)
    await load_curves(bench, held)
    await bench.program_globals(held[0].globals_)
    for job in held:
        await push_accepted(bench, job)
    assert (await bench.fields("STATUS"))["QUEUE_LEVEL"] == 2

    await bench.write("CTRL", make_value("CTRL", ABORT=1))
    pending = await wait_interrupt(bench, Interrupt.ABORT_DONE, timeout=2000)
    assert pending == Interrupt.ABORT_DONE, f"INT_STATUS 0x{pending:x}"
    state = await bench.fields("STATUS")
    assert state == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"after ABORT: {state}"
    await bench.write("INT_STATUS", 0xF)

    bench.log.info("setting ENABLE runs nothing")
    await bench.write("CTRL", ENABLE)
    await ClockCycles(dut.clk, QUIET)
    assert not monitor.ar and not monitor.aw, "an emptied frame ran"
    assert (await bench.fields("DONE_STATUS"))["COUNT"] == 0
    await push_accepted(bench, following)
    await bench.wait_frames(1)
    for job in held:
        problems = never_ran(bench, monitor, job)
        assert not problems, problems
    verify(bench, [following])


@cocotb.test()
async def test_abort_halted(dut):
    """ABORT with RESUME while halted: the abort wins, the queue empties and the block leaves halt"""
    bench, monitor, rng, allocator = await open_bench(dut, 15, interrupts=Interrupt.FRAME_ERROR, watchdog=400_000)
    failing = new_job(bench, rng, allocator, 40, 10, exposures=2, frame_id=0x3F01)
    queued = new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x3F02)
    following = new_job(bench, rng, allocator, 32, 8, exposures=3, ref_enable=True, frame_id=0x3F03)
    await load_curves(bench, [failing])
    await bench.program_globals(failing.globals_)
    inject(bench, failing, "E1", Resp.DECERR, first_row=3, rows=1)
    await push_accepted(bench, failing)
    await push_accepted(bench, queued)
    await wait_interrupt(bench, Interrupt.FRAME_ERROR)
    await check_halted(bench, monitor, failing, Stream.E1, Resp.DECERR, queued_level=1)
    bench.dram.clear_errors()
    await bench.write("INT_STATUS", 0xF)

    await bench.write("CTRL", make_value("CTRL", ENABLE=1, ABORT=1, RESUME=1))
    pending = await wait_interrupt(bench, Interrupt.ABORT_DONE, timeout=2000)
    assert pending == Interrupt.ABORT_DONE, f"INT_STATUS 0x{pending:x}"
    state = await bench.fields("STATUS")
    assert state == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"after ABORT: {state}"
    errors = await bench.fields("ERR_STATUS")
    assert errors["VALID"] == 1 and errors["FRAME_ID"] == failing.frame.frame_id, f"ERR_STATUS {errors}"
    await bench.write("INT_STATUS", 0xF)
    await ClockCycles(dut.clk, QUIET)
    problems = never_ran(bench, monitor, queued)
    assert not problems, problems

    await push_accepted(bench, following)
    await bench.wait_frames(1)
    verify(bench, [following])


@cocotb.test()
async def test_reset_mid_frame(dut):
    """rst_n with read bursts outstanding and a write burst part sent, then an access in the first cycle"""
    bench, monitor, rng, allocator = await open_bench(dut, 16, watchdog=600_000)
    running = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, frame_id=0x4001)
    queued = new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x4002)
    following = new_job(bench, rng, allocator, 64, 12, exposures=3, ref_enable=True, cfa=1, frame_id=0x4003)
    await load_curves(bench, [running])
    await bench.program_globals(running.globals_)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)

    # Hold W inside a burst of at least eight beats
    hold = w_hold(bench)
    await monitor.until(lambda m: m.writes_open() > 0 and m.aw[-1].beats >= 8 and m.beats_in_open_burst() >= 5,
                        timeout=100_000, what="a write burst five beats in")
    hold.hold()
    await monitor.until(lambda m: m.reads_outstanding() >= 4, timeout=20_000, what="four read bursts outstanding")
    bench.log.info("rst_n with %d read bursts outstanding and a write burst %d beats in", monitor.reads_outstanding(),
                   monitor.beats_in_open_burst())

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(8):
        await RisingEdge(dut.clk)
        await ReadOnly()
        busy = [name for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                                  "s_axil_rvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid")
                if str(getattr(dut, name).value) != "0"]
        assert not busy, f"in reset these are not low: {busy}"
    await FallingEdge(dut.clk)
    hold.release()
    reset_cycle = monitor.cycle

    # Register accesses waiting as rst_n rises
    write = cocotb.start_soon(bench.write_raw(REGISTERS["INT_ENABLE"], 0xF))
    read = cocotb.start_soon(bench.read_raw(REGISTERS["ID"]))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    presented = str(dut.s_axil_awvalid.value) + str(dut.s_axil_arvalid.value)
    assert presented == "11", f"accesses not presented in the first cycle after reset (aw, ar valid {presented})"
    assert await write == Resp.OKAY, "write in the first cycle after reset refused"
    value, resp = await read
    assert resp == Resp.OKAY and value == 0x5148_4452, f"first read returned 0x{value:08x} {Resp(resp).name}"
    assert await bench.read("INT_ENABLE") == 0xF, "the write in the first cycle after reset was lost"

    bench.log.info("registers after the reset")
    for name, expected in RESET_STATE.items():
        value = await bench.read(name)
        assert value == expected, f"{name} reads 0x{value:08x} after reset, expected 0x{expected:08x}"

    # Nothing runs from before the reset
    await bench.write("CTRL", ENABLE)
    await ClockCycles(dut.clk, QUIET)
    after_reset = [r for r in monitor.ar if r.cycle > reset_cycle] + [w for w in monitor.aw if w.cycle > reset_cycle]
    assert not after_reset, f"{len(after_reset)} bursts after reset with an empty queue"

    # A new frame with reprogrammed curves and settings
    await load_curves(bench, [following])
    await bench.program_globals(following.globals_)
    await push_accepted(bench, following)
    await bench.wait_frames(1)
    verify(bench, [following])
    problems = []
    reads = [r for r in monitor.ar if r.cycle > reset_cycle]
    for burst in reads:
        inside = any(base <= burst.address and burst.address + 16 * burst.beats <= base + stride * following.frame.height
                     for name, (base, stride) in following.place.streams.items() if name != "OUT" and stride)
        if not inside:
            problems.append(f"read 0x{burst.address:08x}+{burst.beats} outside the new frame")
    writes = [w for w in monitor.aw if w.cycle > reset_cycle]
    out_base, out_stride = following.place.streams["OUT"]
    for burst in writes:
        inside = (out_base <= burst.address < out_base + out_stride * following.frame.height or
                  following.place.stats <= burst.address < following.place.stats + 512)
        if not inside:
            problems.append(f"write 0x{burst.address:08x}+{burst.beats} outside the new frame")
    beats_after = sum(1 for c in monitor.r_last if c > reset_cycle)
    if beats_after != len(reads):
        problems.append(f"{beats_after} read bursts ended after reset against {len(reads)} requested")
    w_after = sum(1 for c, _ in monitor.w_beats if c > reset_cycle)
    if w_after != sum(w.beats for w in writes):
        problems.append(f"{w_after} W beats after reset against {sum(w.beats for w in writes)} announced")
    assert not problems, problems
    assert record_untouched(bench, running), "the frame cut by reset wrote its statistics record"
    problems = never_ran(bench, monitor, queued)
    assert not problems, problems


@cocotb.test()
async def test_abort_during_error_teardown(dut):
    """ABORT while an error teardown drains: FRAME_ERROR and ERR_STATUS, then ABORT_DONE, and no halt"""
    bench, monitor, rng, allocator = await open_bench(dut, 17, watchdog=400_000)
    failing = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, frame_id=0x4101)
    queued = new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x4102)
    following = new_job(bench, rng, allocator, 40, 8, exposures=2, cfa=3, frame_id=0x4103)
    await load_curves(bench, [failing])
    await bench.program_globals(failing.globals_)
    inject(bench, failing, "E0", Resp.DECERR, first_row=4, rows=1)
    await push_accepted(bench, failing)
    await push_accepted(bench, queued)

    error_cycle = await monitor.until(lambda m: m.r_errors, timeout=100_000, what="the error response")
    await bench.write("CTRL", ABORT)
    abort_cycle = monitor.lite_aw[-1][0]
    pending = await wait_interrupt(bench, Interrupt.ABORT_DONE, timeout=5000)
    bench.log.info("error at %d, ABORT at %d, last read beat at %d", error_cycle, abort_cycle, max(monitor.r_last))
    assert max(monitor.r_last) > abort_cycle, "the teardown had ended before the abort arrived"
    assert pending == Interrupt.FRAME_ERROR | Interrupt.ABORT_DONE, f"INT_STATUS 0x{pending:x}"
    errors = await bench.fields("ERR_STATUS")
    expected = {"STREAM": int(Stream.E0), "RESP": int(Resp.DECERR), "VALID": 1, "FRAME_ID": failing.frame.frame_id}
    assert errors == expected, f"ERR_STATUS {errors}, expected {expected}"
    state = await bench.fields("STATUS")
    assert state == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"after the abort: {state}"
    assert record_untouched(bench, failing), "the failed frame wrote its statistics record"
    bench.dram.clear_errors()
    await bench.write("INT_STATUS", 0xF)
    await ClockCycles(dut.clk, QUIET)
    problems = never_ran(bench, monitor, queued)
    assert not problems, problems

    await push_accepted(bench, following)
    await bench.wait_frames(1)
    verify(bench, [following])


@cocotb.test()
async def test_abort_at_completion(dut):
    """ABORT landing around the cycle in which a frame completes, with a frame queued behind it"""
    bench, monitor, rng, allocator = await open_bench(dut, 18, watchdog=800_000, b_stall=0.0)
    responses = b_hold(bench, probability=0.0)
    outcomes = []
    done = 0
    for delay in range(-4, 6):
        job = new_job(bench, rng, allocator, 16, 8, exposures=1, frame_id=0x4200 + delay + 8)
        queued = new_job(bench, rng, allocator, 16, 8, exposures=2, frame_id=0x4210 + delay + 8)
        if not outcomes:
            await load_curves(bench, [job])
            await bench.program_globals(job.globals_)
        await push_accepted(bench, job)
        await push_accepted(bench, queued)

        resp, offset = await land_at_completion(bench, monitor, responses, job, REGISTERS["CTRL"], ABORT, delay)
        assert resp == Resp.OKAY
        pending = await wait_interrupt(bench, Interrupt.ABORT_DONE, timeout=5000)
        await wait_idle(bench)
        completed = bool(pending & Interrupt.FRAME_DONE)
        outcomes.append((offset, completed))
        state = await bench.fields("STATUS")
        assert state == {"BUSY": 0, "HALTED": 0, "ABORTING": 0, "QUEUE_LEVEL": 0}, f"offset {offset}: {state}"
        assert not pending & Interrupt.FRAME_ERROR, f"offset {offset}: FRAME_ERROR"
        status = await bench.fields("DONE_STATUS")
        if completed:
            done += 1
            assert status == {"FRAME_ID": job.frame.frame_id, "COUNT": done}, f"offset {offset}: DONE_STATUS {status}"
            verify(bench, [job])
        else:
            assert status["COUNT"] == done, f"offset {offset}: DONE_STATUS counted a frame without FRAME_DONE"
            assert offset < 2, f"ABORT {offset} cycles after the last write response aborted the frame"
        assert record_untouched(bench, queued), f"offset {offset}: the queued frame completed"
        await bench.write("INT_STATUS", 0xF)
    bench.log.info("abort offset from the last write response, and whether the frame completed: %s", outcomes)
    assert any(completed for _, completed in outcomes), "no frame completed around the abort"
