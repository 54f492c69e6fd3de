# HDR block register port, queue, curve banks and interrupts

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from sqbtb.regs import Resp

from hdrmodel import Globals, run_frame, typical_curves
from hdrtb import HdrBench, Interrupt, Reason, bank_base, describe, inject, make_value
from hdrtb.monitor import b_hold
from hdrtb.regs import REGISTERS
from hdrtb.steps import (frame_registers, land_at_completion, load_curves, never_ran, new_job, open_bench, push_accepted,
                         record_untouched, verify, wait_idle, wait_interrupt)

ID_VALUE = 0x5148_4452
MAX_WIDTH = 2048
STREAM_BEATS = 64
ENABLE = make_value("CTRL", ENABLE=1)
ABORT_IDLE = make_value("CTRL", ABORT=1)

RESET_VALUES = {
    "ID": ID_VALUE, "CONFIG": MAX_WIDTH | STREAM_BEATS << 16, "CTRL": 0, "STATUS": 0, "INT_STATUS": 0,
    "INT_ENABLE": 0, "PUSH": 0, "PUSH_STATUS": 0, "ERR_STATUS": 0, "DONE_STATUS": 0,
    "FRAME_WIDTH": 0, "FRAME_HEIGHT": 0, "FRAME_MODE": 0, "FRAME_ID": 0,
    "E0_BASE": 0, "E0_STRIDE": 0, "E1_BASE": 0, "E1_STRIDE": 0, "E2_BASE": 0, "E2_STRIDE": 0,
    "REF_BASE": 0, "REF_STRIDE": 0, "OUT_BASE": 0, "OUT_STRIDE": 0, "STATS_BASE": 0,
    "E1_RATIO": 0x100, "E2_RATIO": 0x100, "BLACK_R": 0, "BLACK_GR": 0, "BLACK_GB": 0, "BLACK_B": 0,
    "SAT_LEVEL": 0xFFF, "DARK_LEVEL": 0, "SIGMA_K": 0x20,
}
PERF = ("PERF_CYCLES", "PERF_WAIT_E0", "PERF_WAIT_E1", "PERF_WAIT_E2", "PERF_WAIT_REF", "PERF_WAIT_OUT")
READ_ONLY = ("ID", "CONFIG", "STATUS", "PUSH_STATUS", "ERR_STATUS", "DONE_STATUS") + PERF

# Writable bits of each read-write register
WRITABLE = {
    "INT_ENABLE": 0xF, "FRAME_WIDTH": 0x1FFF, "FRAME_HEIGHT": 0x1FFF, "FRAME_MODE": 0x1173, "FRAME_ID": 0xFFFF,
    "E0_BASE": 0xFFFFFFFF, "E0_STRIDE": 0xFFFFFFFF, "E1_BASE": 0xFFFFFFFF, "E1_STRIDE": 0xFFFFFFFF,
    "E2_BASE": 0xFFFFFFFF, "E2_STRIDE": 0xFFFFFFFF, "REF_BASE": 0xFFFFFFFF, "REF_STRIDE": 0xFFFFFFFF,
    "OUT_BASE": 0xFFFFFFFF, "OUT_STRIDE": 0xFFFFFFFF, "STATS_BASE": 0xFFFFFFFF,
    "E1_RATIO": 0xFFFF, "E2_RATIO": 0xFFFF, "BLACK_R": 0xFFF, "BLACK_GR": 0xFFF, "BLACK_GB": 0xFFF,
    "BLACK_B": 0xFFF, "SAT_LEVEL": 0xFFF, "DARK_LEVEL": 0xFFF, "SIGMA_K": 0xFF,
}

# Holes of the map, in the register page and in both curve banks
UNMAPPED = [0x028, 0x02C, 0x048, 0x0FC, 0x144, 0x1FC, 0x21C, 0x300, 0x0FFC,
            0x1044, 0x107C, 0x10C4, 0x1228, 0x12FC, 0x1384, 0x1444, 0x1FFC,
            0x2044, 0x20C4, 0x2228, 0x2384, 0x2444, 0x2FFC, 0x3000, 0x8000, 0xFFFC]

# Knot word written, and read back after the field mask and clamp
KNOT_FIELDS = [
    (0x000, 0xFFFFFFFF, 256), (0x004, 0x1FF, 256), (0x008, 0x101, 256), (0x00C, 0x100, 256), (0x040, 0xFF, 0xFF),
    (0x080, 0xFFFFFFFF, 0xFFF), (0x0C0, 0x123, 0x123),
    (0x100, 0xFFFFFFFF, 0xFFF), (0x224, 0xABC, 0xABC),
    (0x300, 0xFFFFFFFF, 0xFFFF0FFF), (0x380, 0x1234_0567, 0x1234_0567),
    (0x400, 0xFFFFFFFF, 64), (0x404, 0x41, 64), (0x408, 0x40, 64), (0x440, 0x3F, 0x3F),
]


async def read_checked(bench, address):
    value, resp = await bench.read_raw(address)
    assert resp == Resp.OKAY, f"read of 0x{address:04x} answered {Resp(resp).name}"
    return value


async def write_frame(bench, values):
    for name, value in values.items():
        await bench.write(name, value)


async def push_raw(bench):
    await bench.write("PUSH", 1)
    return await bench.fields("PUSH_STATUS")


async def empty_queue(bench):
    """Abort while idle, which empties the queue, and clear the interrupts"""
    await bench.write("CTRL", ABORT_IDLE)
    await wait_interrupt(bench, Interrupt.ABORT_DONE, timeout=2000)
    await bench.write("INT_STATUS", 0xF)
    level = (await bench.fields("STATUS"))["QUEUE_LEVEL"]
    assert level == 0, f"queue holds {level} frames after an abort while idle"


async def irq_level(bench):
    await ClockCycles(bench.dut.clk, 2)
    await ReadOnly()
    level = str(bench.dut.irq.value)
    await RisingEdge(bench.dut.clk)
    return level


@cocotb.test()
async def test_reset_values(dut):
    """Every register of the map reads its reset value"""
    bench = HdrBench(dut, seed=11)
    bench.watchdog(50_000)
    await bench.reset()

    bench.log.info("reading %d registers after reset", len(RESET_VALUES))
    wrong = []
    for name, expected in RESET_VALUES.items():
        value = await read_checked(bench, REGISTERS[name])
        if value != expected:
            wrong.append(f"{name} 0x{value:08x}, expected 0x{expected:08x}")
    assert not wrong, f"registers off their reset values: {wrong}"
    for name in PERF:
        await read_checked(bench, REGISTERS[name])
    assert str(dut.irq.value) == "0", "irq high after reset"

    # Reset again after changing every writable register
    for name, mask in WRITABLE.items():
        await bench.write(name, 0x5A5A_5A5A & mask ^ mask)
    await bench.reset()
    for name in WRITABLE:
        value = await bench.read(name)
        assert value == RESET_VALUES[name], f"{name} reads 0x{value:08x} after a second reset"
    bench.log.info("every register is at its reset value after both resets")


@cocotb.test()
async def test_writable_fields(dut):
    """Read-write registers keep their fields and read 0 elsewhere, knots are masked and clamped"""
    bench = HdrBench(dut, seed=12)
    bench.watchdog(50_000)
    await bench.reset()

    bench.log.info("writing all ones and a pattern to %d registers", len(WRITABLE))
    for pattern in (0xFFFF_FFFF, 0xA5C3_3C5A, 0):
        for name in WRITABLE:
            await bench.write(name, pattern)
        for name, mask in WRITABLE.items():
            value = await bench.read(name)
            assert value == pattern & mask, f"{name} reads 0x{value:08x} after writing 0x{pattern:08x}"

    # ABORT and RESUME read 0
    await bench.write("CTRL", 0xFFFF_FFF9)
    assert await bench.read("CTRL") == 1, "CTRL keeps bits other than ENABLE"
    await bench.write("CTRL", 0)
    assert await bench.read("CTRL") == 0

    bench.log.info("checking knot fields of both banks")
    for bank in (0, 1):
        for offset, word, expected in KNOT_FIELDS:
            address = bank_base(bank) + offset
            await bench.write_addr(address, word)
            value = await bench.read_addr(address)
            assert value == expected, f"knot at 0x{address:04x} reads 0x{value:08x} after 0x{word:08x}, " \
                                      f"expected 0x{expected:08x}"


@cocotb.test()
async def test_unmapped_addresses(dut):
    """Unmapped reads and writes complete with SLVERR, read data 0, and change nothing"""
    bench = HdrBench(dut, seed=13)
    bench.watchdog(80_000)
    await bench.reset()

    # Fill the registers and the knots next to every hole
    for name, mask in WRITABLE.items():
        await bench.write(name, 0x3C3C_3C3C & mask)
    neighbours = sorted({address + step for address in UNMAPPED if 0x1000 <= address < 0x3000
                         for step in (-4, 4) if address + step < 0x3000 and (address + step) & 0xFFF <= 0x440})
    neighbours = [a for a in neighbours if (a & 0xFFF) in {0x040, 0x080, 0x0C0, 0x100, 0x224, 0x300, 0x380,
                                                            0x400, 0x440}]
    for address in neighbours:
        await bench.write_addr(address, 0x0000_0031)
    before = {name: await bench.read(name) for name in WRITABLE}
    knots = {address: await bench.read_addr(address) for address in neighbours}

    bench.log.info("accessing %d unmapped addresses", len(UNMAPPED))
    for address in UNMAPPED:
        value, resp = await bench.read_raw(address)
        assert resp == Resp.SLVERR, f"read of unmapped 0x{address:04x} answered {Resp(resp).name}"
        assert value == 0, f"read of unmapped 0x{address:04x} returned 0x{value:08x}"
        resp = await bench.write_raw(address, 0xFFFF_FFFF)
        assert resp == Resp.SLVERR, f"write of unmapped 0x{address:04x} answered {Resp(resp).name}"

    after = {name: await bench.read(name) for name in WRITABLE}
    changed = [name for name in WRITABLE if after[name] != before[name]]
    assert not changed, f"unmapped writes changed {changed}"
    for address, value in knots.items():
        seen = await bench.read_addr(address)
        assert seen == value, f"knot 0x{address:04x} changed from 0x{value:08x} to 0x{seen:08x}"
    status = await bench.read("STATUS")
    assert status == 0 and await bench.read("INT_STATUS") == 0, "unmapped writes changed the state"


@cocotb.test()
async def test_read_only_writes(dut):
    """Writes to read-only registers complete with OKAY and change nothing"""
    bench, monitor, rng, allocator = await open_bench(dut, 14, watchdog=200_000)
    job = new_job(bench, rng, allocator, 16, 8, exposures=1, frame_id=0x0E14)
    await load_curves(bench, [job])
    await bench.program_globals(job.globals_)
    await push_accepted(bench, job)
    await bench.wait_frames(1)
    await bench.write("INT_STATUS", 0xF)

    before = {name: await bench.read(name) for name in READ_ONLY}
    bench.log.info("writing all ones and zeros to %d read-only registers", len(READ_ONLY))
    for pattern in (0xFFFF_FFFF, 0):
        for name in READ_ONLY:
            resp = await bench.write_raw(REGISTERS[name], pattern)
            assert resp == Resp.OKAY, f"write of read-only {name} answered {Resp(resp).name}"
    after = {name: await bench.read(name) for name in READ_ONLY}
    changed = [f"{name} 0x{before[name]:08x} -> 0x{after[name]:08x}" for name in READ_ONLY if after[name] != before[name]]
    assert not changed, f"read-only registers changed: {changed}"

    # PUSH with bit 0 clear does nothing and reads 0
    status = await bench.read("PUSH_STATUS")
    await bench.write("PUSH", 0xFFFF_FFFE)
    assert await bench.read("PUSH") == 0, "PUSH does not read 0"
    assert await bench.read("PUSH_STATUS") == status, "a PUSH write with bit 0 clear changed PUSH_STATUS"
    assert (await bench.fields("STATUS"))["QUEUE_LEVEL"] == 0, "a PUSH write with bit 0 clear queued a frame"
    assert await bench.read("INT_STATUS") == 0
    assert len(monitor.ar) == len(bench.dram.reads)
    verify(bench, [job])


def refusal_cases(good, width):
    """Register changes from a good three-exposure frame with its reference on, and the reason each gives"""
    stride = 2 * width
    cases = [
        ("width below 16", {"FRAME_WIDTH": 14}, Reason.WIDTH),
        ("width odd", {"FRAME_WIDTH": width + 1}, Reason.WIDTH),
        ("width 0", {"FRAME_WIDTH": 0}, Reason.WIDTH),
        ("width above MAX_WIDTH", {"FRAME_WIDTH": MAX_WIDTH + 2}, Reason.WIDTH),
        ("width at field limit", {"FRAME_WIDTH": 0x1FFE}, Reason.WIDTH),
        ("height below 8", {"FRAME_HEIGHT": 6}, Reason.HEIGHT),
        ("height odd", {"FRAME_HEIGHT": 9}, Reason.HEIGHT),
        ("height above 4096", {"FRAME_HEIGHT": 4098}, Reason.HEIGHT),
        ("height 0", {"FRAME_HEIGHT": 0}, Reason.HEIGHT),
        ("no exposure", {"FRAME_MODE": good["FRAME_MODE"] & ~0x70}, Reason.EXPOSURES),
        ("four exposures", {"FRAME_MODE": good["FRAME_MODE"] & ~0x70 | 0x40}, Reason.EXPOSURES),
        ("seven exposures", {"FRAME_MODE": good["FRAME_MODE"] | 0x70}, Reason.EXPOSURES),
        ("E1 ratio below one", {"E1_RATIO": 0xFF}, Reason.RATIO),
        ("E2 ratio below one", {"E2_RATIO": 0xFF}, Reason.RATIO),
        ("E1 ratio zero", {"E1_RATIO": 0}, Reason.RATIO),
        ("E0 base off 16", {"E0_BASE": good["E0_BASE"] + 8}, Reason.ALIGN),
        ("E1 base off 16", {"E1_BASE": good["E1_BASE"] + 4}, Reason.ALIGN),
        ("E2 base off 16", {"E2_BASE": good["E2_BASE"] + 2}, Reason.ALIGN),
        ("REF base off 16", {"REF_BASE": good["REF_BASE"] + 8}, Reason.ALIGN),
        ("OUT base off 16", {"OUT_BASE": good["OUT_BASE"] + 8}, Reason.ALIGN),
        ("E0 stride off 16", {"E0_STRIDE": good["E0_STRIDE"] + 8}, Reason.ALIGN),
        ("E2 stride off 16", {"E2_STRIDE": good["E2_STRIDE"] + 8}, Reason.ALIGN),
        ("REF stride off 16", {"REF_STRIDE": good["REF_STRIDE"] + 8}, Reason.ALIGN),
        ("OUT stride off 16", {"OUT_STRIDE": good["OUT_STRIDE"] + 8}, Reason.ALIGN),
        ("STATS base off 512", {"STATS_BASE": good["STATS_BASE"] + 256}, Reason.ALIGN),
        ("E0 stride short", {"E0_STRIDE": stride - 16}, Reason.STRIDE),
        ("E1 stride short", {"E1_STRIDE": stride - 16}, Reason.STRIDE),
        ("E2 stride short", {"E2_STRIDE": 0}, Reason.STRIDE),
        ("REF stride short", {"REF_STRIDE": stride - 16}, Reason.STRIDE),
        ("OUT stride short", {"OUT_STRIDE": 16}, Reason.STRIDE),
    ]
    one = good["FRAME_MODE"] & ~0x70 | 0x10
    two = good["FRAME_MODE"] & ~0x70 | 0x20
    no_ref = good["FRAME_MODE"] & ~0x100
    accepted = [
        ("width 16", {"FRAME_WIDTH": 16}),
        ("width MAX_WIDTH", {"FRAME_WIDTH": MAX_WIDTH, **{f"{s}_STRIDE": 2 * MAX_WIDTH
                                                         for s in ("E0", "E1", "E2", "REF", "OUT")}}),
        ("height 8", {"FRAME_HEIGHT": 8}),
        ("height 4096", {"FRAME_HEIGHT": 4096}),
        ("strides equal to the row", {f"{s}_STRIDE": stride for s in ("E0", "E1", "E2", "REF", "OUT")}),
        ("ratios of one", {"E1_RATIO": 0x100, "E2_RATIO": 0x100}),
        ("unused E2 ratio and registers", {"FRAME_MODE": two, "E2_RATIO": 0, "E2_BASE": 3, "E2_STRIDE": 2}),
        ("unused E1 and E2", {"FRAME_MODE": one, "E1_RATIO": 0, "E2_RATIO": 0, "E1_BASE": 8, "E1_STRIDE": 0,
                              "E2_BASE": 4, "E2_STRIDE": 1}),
        ("unused reference", {"FRAME_MODE": no_ref, "REF_BASE": 0x1234_5678, "REF_STRIDE": 6}),
    ]
    return cases, accepted


@cocotb.test()
async def test_push_refusals(dut):
    """Every refusal reason with its code, PUSH_STATUS, the interrupt and the queue unchanged"""
    bench, monitor, rng, allocator = await open_bench(dut, 15, watchdog=400_000)
    await bench.write("CTRL", 0)
    await bench.write("INT_ENABLE", Interrupt.PUSH_REFUSED)
    width = 48
    job = new_job(bench, rng, allocator, width, 8, exposures=3, ref_enable=True, frame_id=0x1500)
    good = frame_registers(job)
    cases, accepted = refusal_cases(good, width)

    bench.log.info("%d refused and %d accepted pushes", len(cases), len(accepted))
    for index, (label, changes, reason) in enumerate(cases):
        frame_id = 0x1510 + index
        await write_frame(bench, {**good, **changes, "FRAME_ID": frame_id})
        status = await push_raw(bench)
        assert status["REASON"] == reason, f"{label}: reason {status['REASON']}, expected {int(reason)}"
        assert status["FRAME_ID"] == frame_id, f"{label}: PUSH_STATUS names frame {status['FRAME_ID']:#x}"
        pending = await bench.read("INT_STATUS")
        assert pending == Interrupt.PUSH_REFUSED, f"{label}: INT_STATUS 0x{pending:x}"
        assert await irq_level(bench) == "1", f"{label}: irq low with PUSH_REFUSED enabled"
        await bench.write("INT_STATUS", Interrupt.PUSH_REFUSED)
        assert await irq_level(bench) == "0", f"{label}: irq stays high after clearing PUSH_REFUSED"
        level = (await bench.fields("STATUS"))["QUEUE_LEVEL"]
        assert level == 0, f"{label}: queue level {level} after a refused push"

    for index, (label, changes) in enumerate(accepted):
        frame_id = 0x1540 + index
        await write_frame(bench, {**good, **changes, "FRAME_ID": frame_id})
        status = await push_raw(bench)
        assert status["REASON"] == Reason.ACCEPTED, f"{label}: refused with reason {status['REASON']}"
        assert status["FRAME_ID"] == frame_id
        assert await bench.read("INT_STATUS") == 0, f"{label}: an accepted push raised an interrupt"
        assert (await bench.fields("STATUS"))["QUEUE_LEVEL"] == 1, f"{label}: not queued"
        await empty_queue(bench)

    # Priority: each fault hides the ones after it
    bench.log.info("checking the order of the checks")
    faults = [("WIDTH", {"FRAME_WIDTH": 15}), ("HEIGHT", {"FRAME_HEIGHT": 7}),
              ("EXPOSURES", {"FRAME_MODE": good["FRAME_MODE"] & ~0x70 | 0x50}), ("RATIO", {"E2_RATIO": 0x80}),
              ("ALIGN", {"OUT_BASE": good["OUT_BASE"] + 4}), ("STRIDE", {"E1_STRIDE": 32})]
    for first in range(len(faults)):
        values = dict(good)
        for _, changes in faults[first:]:
            values.update(changes)
        await write_frame(bench, values)
        status = await push_raw(bench)
        expected = Reason[faults[first][0]]
        assert status["REASON"] == expected, \
            f"with faults {[name for name, _ in faults[first:]]}: reason {status['REASON']}, expected {int(expected)}"
        await bench.write("INT_STATUS", 0xF)

    # FULL comes before every other check
    await write_frame(bench, good)
    for _ in range(2):
        status = await push_raw(bench)
        assert status["REASON"] == Reason.ACCEPTED
    values = dict(good)
    for _, changes in faults:
        values.update(changes)
    await write_frame(bench, {**values, "FRAME_ID": 0x15FF})
    status = await push_raw(bench)
    assert status["REASON"] == Reason.FULL, f"full queue with every fault: reason {status['REASON']}"
    assert status["FRAME_ID"] == 0x15FF
    assert (await bench.fields("STATUS"))["QUEUE_LEVEL"] == 2
    assert await bench.read("INT_STATUS") == Interrupt.PUSH_REFUSED
    assert not monitor.ar, f"{len(monitor.ar)} reads with CTRL.ENABLE clear"
    await empty_queue(bench)


@cocotb.test()
async def test_refusal_keeps_running_frame(dut):
    """Refused pushes while a frame runs and one waits change neither, and never run"""
    bench, monitor, rng, allocator = await open_bench(dut, 16, watchdog=400_000)
    running = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, frame_id=0x1601)
    queued = new_job(bench, rng, allocator, 40, 8, exposures=2, cfa=2, frame_id=0x1602)
    refused = new_job(bench, rng, allocator, 32, 8, exposures=3, ref_enable=True, frame_id=0x1603)
    await load_curves(bench, [running, queued])
    await bench.program_globals(running.globals_)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)

    good = frame_registers(refused)
    cases, _ = refusal_cases(good, refused.frame.width)
    bench.log.info("%d refused pushes while frame %#x runs", len(cases[::3]), running.frame.frame_id)
    for label, changes, reason in cases[::3]:
        await write_frame(bench, {**good, **changes})
        status = await push_raw(bench)
        assert status["REASON"] == reason, f"{label}: reason {status['REASON']}, expected {int(reason)}"
        state = await bench.fields("STATUS")
        assert state["QUEUE_LEVEL"] == 1, f"{label}: queue level {state['QUEUE_LEVEL']}"
    state = await bench.fields("STATUS")
    assert state["BUSY"] == 1, "the first frame finished before the refusals were done; make it larger"
    assert await bench.read("INT_STATUS") & Interrupt.PUSH_REFUSED

    done = await bench.wait_frames(2)
    assert done["FRAME_ID"] == queued.frame.frame_id
    await ClockCycles(dut.clk, 500)
    assert (await bench.fields("DONE_STATUS"))["COUNT"] == 2, "a refused frame ran"
    problems = never_ran(bench, monitor, refused)
    assert not problems, problems
    verify(bench, [running, queued], every_job=[running, queued])


@cocotb.test()
async def test_full_queue(dut):
    """Two queued frames and one running fill the queue; the next push is refused with FULL"""
    bench, monitor, rng, allocator = await open_bench(dut, 17, watchdog=400_000)
    jobs = [new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, frame_id=0x1701),
            new_job(bench, rng, allocator, 24, 8, exposures=1, cfa=1, frame_id=0x1702),
            new_job(bench, rng, allocator, 32, 10, exposures=2, cfa=3, ref_enable=True, frame_id=0x1703)]
    extra = new_job(bench, rng, allocator, 16, 8, exposures=1, frame_id=0x1704)
    await load_curves(bench, jobs)
    await bench.program_globals(jobs[0].globals_)
    for job in jobs:
        await push_accepted(bench, job)
    state = await bench.fields("STATUS")
    assert state["BUSY"] == 1 and state["QUEUE_LEVEL"] == 2, f"three pushes leave {state}"

    reason = await bench.push(extra)
    assert reason == Reason.FULL, f"push onto a full queue: reason {reason}"
    assert await bench.read("INT_STATUS") & Interrupt.PUSH_REFUSED
    state = await bench.fields("STATUS")
    assert state["QUEUE_LEVEL"] == 2, f"refused push changed the queue level to {state['QUEUE_LEVEL']}"

    done = await bench.wait_frames(3)
    assert done["FRAME_ID"] == jobs[-1].frame.frame_id
    await ClockCycles(dut.clk, 500)
    assert (await bench.fields("DONE_STATUS"))["COUNT"] == 3
    problems = never_ran(bench, monitor, extra)
    assert not problems, problems
    verify(bench, jobs, every_job=jobs)

    # Space again once a frame has left
    reason = await bench.push(extra)
    assert reason == Reason.ACCEPTED
    await bench.wait_frames(4)
    verify(bench, [extra])


def busiest_tone_knot(job):
    segments, counts = np.unique(job.expected.segment, return_counts=True)
    return int(segments[np.argmax(counts)])


@cocotb.test()
async def test_curve_bank_in_use(dut):
    """Curve writes to the running and the queued frame's banks are refused and change nothing"""
    bench, monitor, rng, allocator = await open_bench(dut, 18, watchdog=600_000)
    old = typical_curves()
    running = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, bank=0, curves=old,
                      frame_id=0x1801)
    queued = new_job(bench, rng, allocator, 32, 8, exposures=2, bank=1, curves=old, frame_id=0x1802)
    await load_curves(bench, [running, queued])
    await bench.program_globals(running.globals_)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)

    bench.log.info("writing every curve of both banks while they are in use")
    probes = [0x000, 0x040, 0x080, 0x100, 0x1A0, 0x224, 0x300, 0x380, 0x400, 0x440]
    for bank in (0, 1):
        for offset in probes:
            address = bank_base(bank) + offset
            before = await read_checked(bench, address)
            clamped = offset < 0x080 or offset >= 0x400
            changed = (0x15 if before != 0x15 else 0x16) if clamped else before ^ 0x3F
            resp = await bench.write_raw(address, changed)
            assert resp == Resp.SLVERR, f"write to bank {bank} in use at 0x{address:04x} answered {Resp(resp).name}"
            after = await read_checked(bench, address)
            assert after == before, f"refused write changed 0x{address:04x} from 0x{before:08x} to 0x{after:08x}"
    assert (await bench.fields("STATUS"))["BUSY"] == 1, "the running frame finished too early; make it larger"
    await bench.wait_frames(2)
    verify(bench, [running, queued])

    # Writes to the bank of the next frame while the frame before it completes
    bench.log.info("curve writes across the start of a queued frame")
    windows = []
    done = 2
    for round_index in range(4):
        first = new_job(bench, rng, allocator, 32 + 16 * round_index, 8, exposures=1, bank=0, curves=old,
                        frame_id=0x1810 + round_index)
        second = new_job(bench, rng, allocator, 24, 8, exposures=2, bank=1, curves=old, cfa=1,
                         frame_id=0x1820 + round_index)
        knot = busiest_tone_knot(second)
        address = bank_base(1) + 0x100 + 4 * knot
        original = await read_checked(bench, address)
        await push_accepted(bench, first)
        await push_accepted(bench, second)
        await ClockCycles(dut.clk, round_index)
        low, high = second.place.streams["E0"][0], second.place.streams["E0"][0] + 0x1000
        started = len(monitor.reads_in(low, high))
        responses = []
        while not monitor.reads_in(low, high) or len(responses) < 4:
            sent = monitor.cycle
            resp = await bench.write_raw(address, (original + 0x400) & 0xFFF)
            responses.append((sent, resp))
            if bench.cycle > 300_000:
                break
        assert started == 0, "the second frame started before the writes"
        refused = [resp for _, resp in responses if resp != Resp.SLVERR]
        assert not refused, f"round {round_index}: {len(refused)} writes to bank 1 not refused"
        assert await read_checked(bench, address) == original, "a refused write changed the knot"

        # Report where the writes landed against the first frame's completion
        await bench.wait_frames(done + 2)
        done += 2
        last_burst = max(index for index, burst in enumerate(monitor.aw)
                         if first.place.stats <= burst.address < first.place.stats + 512)
        last_response = monitor.b[last_burst]
        first_read = min(r.cycle for r in monitor.reads_in(low, high))
        landed = [cycle - last_response for cycle, address_seen in monitor.lite_aw
                  if address_seen == address and last_response - 8 <= cycle <= first_read]
        windows.append((first_read - last_response, landed))
        verify(bench, [first, second])
    bench.log.info("handover windows (cycles from completion to next read, write offsets): %s", windows)
    assert any(0 <= offset <= window for window, landed in windows for offset in landed), \
        f"no write landed between a completion and the next frame's first read: {windows}"


@cocotb.test()
async def test_free_bank_write(dut):
    """Writing the bank no frame names is accepted and the next frame uses it"""
    bench, monitor, rng, allocator = await open_bench(dut, 19, watchdog=600_000)
    old = typical_curves()
    new = typical_curves(knee=64.0, read_noise=3.0, weight=(2000, 3300), motion=(16, 256, 1024))
    running = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, bank=0, curves=old,
                      frame_id=0x1901)
    await load_curves(bench, [running])
    await bench.program_curves(1, old)
    await bench.program_globals(running.globals_)
    await push_accepted(bench, running)

    bench.log.info("writing bank 1 while bank 0 is in use")
    await bench.program_curves(1, new)
    assert (await bench.fields("STATUS"))["BUSY"] == 1, "the running frame finished too early; make it larger"
    following = new_job(bench, rng, allocator, 48, 10, exposures=3, ref_enable=True, bank=1, curves=new,
                        frame_id=0x1902)
    assert not np.array_equal(run_frame(following.frame, following.globals_, old, *following.raws,
                                        ref=following.ref).out, following.expected.out), \
        "the new curves change nothing on this frame"
    await push_accepted(bench, following)
    await bench.wait_frames(2)
    verify(bench, [running, following])

    # Bank 0 is free again once its frame is done
    await bench.program_curves(0, new)
    last = new_job(bench, rng, allocator, 32, 8, exposures=2, bank=0, curves=new, frame_id=0x1903)
    await push_accepted(bench, last)
    await bench.wait_frames(3)
    verify(bench, [last])


@cocotb.test()
async def test_globals_at_push(dut):
    """Global settings written while a frame waits do not reach it"""
    bench, monitor, rng, allocator = await open_bench(dut, 20, watchdog=600_000)
    first = Globals(black=(64, 60, 58, 66), sat_level=4000, dark_level=72, sigma_k=0x20)
    second = Globals(black=(120, 20, 90, 40), sat_level=3000, dark_level=200, sigma_k=0x48)
    running = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, globals_=first,
                      frame_id=0x2001)
    queued = new_job(bench, rng, allocator, 48, 12, exposures=3, ref_enable=True, globals_=first,
                     frame_id=0x2002)
    later = new_job(bench, rng, allocator, 48, 12, exposures=3, ref_enable=True, globals_=second,
                    frame_id=0x2003)
    other = run_frame(queued.frame, second, queued.curves, *queued.raws, ref=queued.ref)
    assert not np.array_equal(other.out, queued.expected.out) and other.stats != queued.expected.stats, \
        "the second settings change nothing on the queued frame"

    await load_curves(bench, [running])
    await bench.program_globals(first)
    await push_accepted(bench, running)
    await push_accepted(bench, queued)

    bench.log.info("writing new global settings while frame %#x waits", queued.frame.frame_id)
    await bench.program_globals(second)
    state = await bench.fields("STATUS")
    assert state["BUSY"] == 1 and state["QUEUE_LEVEL"] == 1, f"queued frame left early: {state}"
    values = [await bench.read(name) for name in ("BLACK_R", "BLACK_GR", "BLACK_GB", "BLACK_B")]
    assert tuple(values) == second.black, f"black levels read {values}"
    assert await bench.read("SAT_LEVEL") == second.sat_level
    assert await bench.read("DARK_LEVEL") == second.dark_level
    assert await bench.read("SIGMA_K") == second.sigma_k

    await push_accepted(bench, later)
    await bench.wait_frames(3)
    verify(bench, [running, queued, later])


@cocotb.test()
async def test_interrupts(dut):
    """INT_STATUS bits are set whatever INT_ENABLE holds, clear by W1C, and irq follows the enables"""
    bench, monitor, rng, allocator = await open_bench(dut, 21, interrupts=0, watchdog=400_000)
    failing = new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x2101)
    good = new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x2102)
    await load_curves(bench, [failing])
    await bench.program_globals(failing.globals_)

    bench.log.info("raising every interrupt with INT_ENABLE clear")
    inject(bench, failing, "E0", 3, first_row=2, rows=2)
    await push_accepted(bench, failing)
    await wait_interrupt(bench, Interrupt.FRAME_ERROR)
    bench.dram.clear_errors()
    await bench.write("CTRL", ENABLE | ABORT_IDLE)
    await wait_interrupt(bench, Interrupt.ABORT_DONE)
    await push_accepted(bench, good)
    await wait_interrupt(bench, Interrupt.FRAME_DONE)
    await bench.write("FRAME_WIDTH", 15)
    await bench.write("PUSH", 1)
    pending = await bench.read("INT_STATUS")
    assert pending == 0xF, f"INT_STATUS 0x{pending:x} with every event raised"
    assert str(dut.irq.value) == "0", "irq high with INT_ENABLE clear"

    bench.log.info("irq against every INT_ENABLE value")
    for enable in range(16):
        await bench.write("INT_ENABLE", enable)
        assert await irq_level(bench) == ("1" if enable else "0"), f"irq wrong with INT_ENABLE 0x{enable:x}"

    # Writing 0 clears nothing, each 1 clears its own bit
    await bench.write("INT_STATUS", 0)
    assert await bench.read("INT_STATUS") == 0xF, "writing 0 to INT_STATUS cleared a bit"
    remaining = 0xF
    for bit in (Interrupt.PUSH_REFUSED, Interrupt.FRAME_DONE, Interrupt.ABORT_DONE, Interrupt.FRAME_ERROR):
        await bench.write("INT_ENABLE", bit)
        assert await irq_level(bench) == "1"
        await bench.write("INT_STATUS", bit)
        remaining &= ~bit
        pending = await bench.read("INT_STATUS")
        assert pending == remaining, f"clearing 0x{int(bit):x} left 0x{pending:x}, expected 0x{remaining:x}"
        assert await irq_level(bench) == "0", f"irq high after clearing its only enabled bit 0x{int(bit):x}"
        await bench.write("INT_ENABLE", 0xF)
        assert await irq_level(bench) == ("1" if remaining else "0")
    await bench.write("INT_STATUS", 0xF)
    assert await bench.read("INT_STATUS") == 0
    verify(bench, [good])

    # An enabled event raises irq with no register access
    await bench.write("INT_ENABLE", Interrupt.FRAME_DONE)
    another = new_job(bench, rng, allocator, 16, 8, exposures=1, frame_id=0x2103)
    await push_accepted(bench, another)
    last = len(monitor.b)
    rises = len(monitor.irq_rises)
    await RisingEdge(dut.irq)
    await RisingEdge(dut.clk)
    assert len(monitor.irq_rises) > rises
    assert len(monitor.b) > last and monitor.irq_rises[-1] >= monitor.b[-1], \
        "irq rose before the frame's last write response"
    verify(bench, [another])


@cocotb.test()
async def test_enable_holds_queue(dut):
    """CTRL.ENABLE clear holds queued frames, set releases them, and a running frame completes"""
    bench, monitor, rng, allocator = await open_bench(dut, 22, watchdog=600_000)
    await bench.write("CTRL", 0)
    jobs = [new_job(bench, rng, allocator, 32, 8, exposures=2, frame_id=0x2201),
            new_job(bench, rng, allocator, 24, 10, exposures=1, cfa=2, frame_id=0x2202)]
    await load_curves(bench, jobs)
    await bench.program_globals(jobs[0].globals_)
    for job in jobs:
        await push_accepted(bench, job)
    await ClockCycles(dut.clk, 2000)
    state = await bench.fields("STATUS")
    assert state["QUEUE_LEVEL"] == 2 and state["BUSY"] == 0, f"with ENABLE clear: {state}"
    assert not monitor.ar and not monitor.aw, "memory traffic with ENABLE clear"

    bench.log.info("setting ENABLE releases both frames")
    await bench.write("CTRL", ENABLE)
    await bench.wait_frames(2)
    verify(bench, jobs)

    # Clear ENABLE while a frame runs
    running = new_job(bench, rng, allocator, 128, 16, exposures=3, ref_enable=True, frame_id=0x2203)
    held = new_job(bench, rng, allocator, 32, 8, exposures=1, frame_id=0x2204)
    await push_accepted(bench, running)
    await push_accepted(bench, held)
    await bench.write("CTRL", 0)
    assert (await bench.fields("STATUS"))["BUSY"] == 1, "the running frame finished too early"
    done = await bench.wait_frames(3)
    assert done["FRAME_ID"] == running.frame.frame_id
    mark = monitor.cycle
    await ClockCycles(dut.clk, 2000)
    state = await bench.fields("STATUS")
    assert state["QUEUE_LEVEL"] == 1 and state["BUSY"] == 0, f"after the running frame: {state}"
    problems = never_ran(bench, monitor, held)
    assert not problems, problems
    assert not [r for r in monitor.ar if r.cycle > mark], "reads with ENABLE clear"

    await bench.write("CTRL", ENABLE)
    done = await bench.wait_frames(4)
    assert done["FRAME_ID"] == held.frame.frame_id
    verify(bench, [running, held])


@cocotb.test()
async def test_done_status(dut):
    """DONE_STATUS names the last completed frame and counts frames"""
    bench, monitor, rng, allocator = await open_bench(dut, 23, watchdog=400_000)
    ids = [0xBEEF, 0x0001, 0xFFFF, 0x0000, 0x8000]
    jobs = [new_job(bench, rng, allocator, 16, 8, exposures=1 + index % 3, frame_id=frame_id)
            for index, frame_id in enumerate(ids)]
    await load_curves(bench, jobs)
    await bench.program_globals(jobs[0].globals_)
    for count, job in enumerate(jobs, start=1):
        await push_accepted(bench, job)
        await wait_interrupt(bench, Interrupt.FRAME_DONE)
        done = await bench.fields("DONE_STATUS")
        await bench.write("INT_STATUS", Interrupt.FRAME_DONE)
        assert done == {"FRAME_ID": job.frame.frame_id, "COUNT": count}, \
            f"after {describe(job)}: DONE_STATUS {done}"
        state = await wait_idle(bench)
        assert state["QUEUE_LEVEL"] == 0
    verify(bench, jobs, every_job=jobs)


@cocotb.test()
async def test_w1c_meets_frame_done(dut):
    """A write of 1 to FRAME_DONE around the cycle in which a frame sets it: set if the clear came first"""
    bench, monitor, rng, allocator = await open_bench(dut, 24, watchdog=600_000, b_stall=0.0)
    responses = b_hold(bench, probability=0.0)
    warm = new_job(bench, rng, allocator, 16, 8, exposures=1, frame_id=0x2400)
    await load_curves(bench, [warm])
    await bench.program_globals(warm.globals_)
    await push_accepted(bench, warm)
    await wait_interrupt(bench, Interrupt.FRAME_DONE)

    outcomes = []
    for count, delay in enumerate(range(-4, 6), start=2):
        job = new_job(bench, rng, allocator, 16, 8, exposures=1 + count % 3, frame_id=0x2400 + count)
        await push_accepted(bench, job)
        resp, offset = await land_at_completion(bench, monitor, responses, job, REGISTERS["INT_STATUS"],
                                                Interrupt.FRAME_DONE, delay)
        assert resp == Resp.OKAY
        await ClockCycles(dut.clk, 16)
        pending = await bench.read("INT_STATUS")
        done = await bench.fields("DONE_STATUS")
        assert done == {"FRAME_ID": job.frame.frame_id, "COUNT": count}, f"offset {offset}: DONE_STATUS {done}"
        still_set = bool(pending & Interrupt.FRAME_DONE)
        outcomes.append((offset, still_set))
        if offset <= -1:
            assert still_set, f"a clear {-offset} cycles before the frame completed hid its FRAME_DONE"
        if offset >= 3:
            assert not still_set, f"a clear {offset} cycles after the completion left FRAME_DONE set"
        verify(bench, [job])
    bench.log.info("clear offset from the last write response, and FRAME_DONE after it: %s", outcomes)


@cocotb.test()
async def test_curve_write_at_completion(dut):
    """A curve write into the running frame's bank as it completes is refused unchanged or done, either way"""
    bench, monitor, rng, allocator = await open_bench(dut, 25, watchdog=600_000, b_stall=0.0)
    responses = b_hold(bench, probability=0.0)
    curves = typical_curves()
    outcomes = []
    for round_index, delay in enumerate(range(-4, 6)):
        job = new_job(bench, rng, allocator, 16, 8, exposures=2, bank=0, curves=curves, frame_id=0x2500 + round_index)
        if not outcomes:
            await load_curves(bench, [job])
            await bench.program_globals(job.globals_)
        address = bank_base(0) + 0x100 + 4 * busiest_tone_knot(job)
        original = await bench.read_addr(address)
        changed = original ^ 0x155
        await push_accepted(bench, job)
        resp, offset = await land_at_completion(bench, monitor, responses, job, address, changed, delay)
        seen = await bench.read_addr(address)
        outcomes.append((offset, Resp(resp).name))
        if resp == Resp.SLVERR:
            assert seen == original, f"offset {offset}: refused write changed the knot to 0x{seen:x}"
        else:
            assert resp == Resp.OKAY and seen == changed, f"offset {offset}: {Resp(resp).name}, knot 0x{seen:x}"
        if offset <= -2:
            assert resp == Resp.SLVERR, f"a write {-offset} cycles before the frame completed was accepted"
        if offset >= 2:
            assert resp == Resp.OKAY, f"a write {offset} cycles after the frame completed was refused"
        await bench.wait_frames(round_index + 1)
        verify(bench, [job])
        await bench.write_addr(address, original)
    bench.log.info("curve write offset from the last write response, and its response: %s", outcomes)


@cocotb.test()
async def test_push_meets_take(dut):
    """A push around the cycle in which frame control takes a frame from a full queue"""
    bench, monitor, rng, allocator = await open_bench(dut, 26, watchdog=900_000, b_stall=0.0)
    responses = b_hold(bench, probability=0.0)
    outcomes = []
    done = 0
    for round_index, delay in enumerate(range(-4, 14, 2)):
        base = 0x2600 + 0x10 * round_index
        running = new_job(bench, rng, allocator, 48, 8, exposures=1, frame_id=base)
        queued = [new_job(bench, rng, allocator, 16, 8, exposures=1 + index, frame_id=base + 1 + index)
                  for index in range(2)]
        extra = new_job(bench, rng, allocator, 16, 8, exposures=3, frame_id=base + 3)
        if not outcomes:
            await load_curves(bench, [running])
            await bench.program_globals(running.globals_)
        for job in [running, *queued]:
            await push_accepted(bench, job)
        await write_frame(bench, frame_registers(extra))
        assert (await bench.fields("STATUS"))["QUEUE_LEVEL"] == 2, "the queue is not full before the push"

        resp, offset = await land_at_completion(bench, monitor, responses, running, REGISTERS["PUSH"], 1, delay)
        assert resp == Resp.OKAY
        status = await bench.fields("PUSH_STATUS")
        assert status["FRAME_ID"] == extra.frame.frame_id
        accepted = status["REASON"] == Reason.ACCEPTED
        assert accepted or status["REASON"] == Reason.FULL, f"offset {offset}: reason {status['REASON']}"
        push_cycle = max(cycle for cycle, address in monitor.lite_aw if address == REGISTERS["PUSH"])
        jobs = [running, *queued] + ([extra] if accepted else [])
        done += len(jobs)
        await bench.wait_frames(done)

        # Outcome against the completion and the next frame's first read request
        low = queued[0].place.streams["E0"][0]
        first_read = min(r.cycle for r in monitor.reads_in(low, low + 0x1000))
        window = first_read - (push_cycle - offset)
        outcomes.append((offset, window, "accepted" if accepted else "FULL"))
        if offset <= -1:
            assert not accepted, f"a push {-offset} cycles before the running frame completed was accepted"
        if push_cycle > first_read:
            assert accepted, "a push after the next frame's first read was refused as FULL"
        await ClockCycles(dut.clk, 200)
        assert (await bench.fields("DONE_STATUS"))["COUNT"] == done, f"offset {offset}: a refused frame ran"
        verify(bench, jobs)
        if not accepted:
            assert record_untouched(bench, extra), f"offset {offset}: the refused frame wrote its record"
    bench.log.info("push offset from the last write response, cycles to the next frame's read, outcome: %s",
                   outcomes)
    assert {outcome for _, _, outcome in outcomes} == {"accepted", "FULL"}, "the sweep missed one outcome"
