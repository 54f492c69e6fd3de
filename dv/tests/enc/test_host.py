# Encoder register port, push checks, queue and interrupts

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from sqbtb.regs import Resp

from encmodel import I_FRAME, IDR, P_FRAME
from enctb import (REASONS, REGISTERS, STREAMS, EncBench, H, check_decoded, check_frame, describe, frame_registers,
                   new_jobs, open_bench, push, run_jobs, status_fields, verify)
from enctb.scenes import moved, regs, texture
from enctb.steps import collect_records

MAX_WIDTH = int(os.environ.get("ENC_MAX_WIDTH", "2048"))

READ_ONLY = ("ID", "CONFIG", "STATUS", "PUSH_STATUS", "ERR_STATUS", "ERR_MB", "DONE_STATUS", "DONE_BYTES",
             "DONE_SKIP", "DONE_INTER", "DONE_I16", "DONE_I4", "DONE_PCM", "DONE_COST", "PERF_CYCLES",
             "PERF_WAIT_FETCH", "PERF_WAIT_STREAM", "PERF_DROPPED")
WHOLE = 0xFFFF_FFFF

# Readable bits of each read-write register
READ_WRITE = {
    "INT_ENABLE": H.INT_ALL,
    "FRAME_TYPE": H.TYPE_MASK,
    "FRAME_QP": H.FRAME_QP_VALUE(H.QP_MASK, H.CHROMA_OFFSET_MASK),
    "FRAME_NUM": H.FRAME_NUM_VALUE(H.FRAME_NUM_MASK, H.LOG2_MAX_FRAME_NUM_MASK),
    "FRAME_IDR": H.FRAME_IDR_VALUE(H.IDR_PIC_ID_MASK, H.PPS_ID_MASK),
    "FRAME_SLICE": H.SLICE_ROWS_MASK,
    "FRAME_MODES": H.FRAME_MODES_VALUE(H.MODE_ENABLE_MASK, H.INTRA_PENALTY_MASK),
    "FRAME_WIDTH": H.DIM_MASK,
    "FRAME_HEIGHT": H.DIM_MASK,
    "FRAME_ID": H.FRAME_ID_MASK,
    "SRC_LUMA": WHOLE, "SRC_CHROMA": WHOLE, "SRC_STRIDE": WHOLE,
    "REF_LUMA": WHOLE, "REF_CHROMA": WHOLE, "REF_STRIDE": WHOLE,
    "REC_LUMA": WHOLE, "REC_CHROMA": WHOLE, "REC_STRIDE": WHOLE,
    "SIDE_BASE": WHOLE, "SIDE_CTRL": H.SIDE_ENABLE, "OUT_BASE": WHOLE, "OUT_SIZE": WHOLE,
}
UNMAPPED = (0x048, 0x04C, 0x060, 0x07C, 0x0FC, 0x158, 0x15C, 0x200, 0x1000, 0xFFFC)

# A frame that every check accepts: 64x48 with planes apart
VALID = {
    "FRAME_TYPE": H.TYPE_P, "FRAME_QP": H.FRAME_QP_VALUE(26, 0), "FRAME_NUM": H.FRAME_NUM_VALUE(1, 4),
    "FRAME_IDR": 0, "FRAME_SLICE": 0, "FRAME_MODES": H.FRAME_MODES_RESET, "FRAME_WIDTH": 64, "FRAME_HEIGHT": 48,
    "FRAME_ID": 0x77, "SRC_LUMA": 0x10_0000, "SRC_CHROMA": 0x11_0000, "SRC_STRIDE": 128,
    "REF_LUMA": 0x20_0000, "REF_CHROMA": 0x21_0000, "REF_STRIDE": 64,
    "REC_LUMA": 0x30_0000, "REC_CHROMA": 0x31_0000, "REC_STRIDE": 64,
    "SIDE_BASE": 0x40_0000, "SIDE_CTRL": H.SIDE_ENABLE, "OUT_BASE": 0x50_0000, "OUT_SIZE": 0x1000,
}


async def snapshot(bench):
    """Every readable register"""
    values = {}
    for name, address in REGISTERS.items():
        if name != "PUSH":
            values[name] = await bench.read_addr(address)
    return values


@cocotb.test()
async def test_id_and_config(dut):
    bench = EncBench(dut, seed=1)
    await bench.reset()
    identity = await bench.read("ID")
    assert identity == H.ID_VALUE, f"ID 0x{identity:08x}"
    config = await bench.read("CONFIG")
    assert H.CONFIG_MAX_WIDTH(config) == MAX_WIDTH, f"CONFIG.MAX_WIDTH {H.CONFIG_MAX_WIDTH(config)}"
    assert config == H.CONFIG_MAX_WIDTH(config), f"CONFIG 0x{config:08x} has bits outside MAX_WIDTH"
    bench.log.info("ID 0x%08x, MAX_WIDTH %d", identity, MAX_WIDTH)


@cocotb.test()
async def test_reset_values(dut):
    """Every register resets to 0 except ID, CONFIG and FRAME_MODES; PUSH reads 0"""
    bench = EncBench(dut, seed=2)
    await bench.reset()
    values = await snapshot(bench)
    wrong = []
    for name, value in values.items():
        expected = {"ID": H.ID_VALUE, "CONFIG": MAX_WIDTH, "FRAME_MODES": H.FRAME_MODES_RESET}.get(name, 0)
        if value != expected:
            wrong.append(f"{name} 0x{value:08x}, expected 0x{expected:08x}")
    value, resp = await bench.read_raw(REGISTERS["PUSH"])
    if (value, resp) != (0, Resp.OKAY):
        wrong.append(f"PUSH reads 0x{value:x} with {Resp(resp).name}")
    assert not wrong, f"reset values: {wrong}"
    assert str(dut.irq.value) == "0", "irq is high after reset"


@cocotb.test()
async def test_read_write_registers(dut):
    """Read-write registers keep their named bits and read 0 elsewhere"""
    bench = EncBench(dut, seed=3)
    await bench.reset()
    rng = np.random.default_rng(3)
    for name, mask in READ_WRITE.items():
        for value in (WHOLE, 0, int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32))):
            await bench.write(name, value)
            seen = await bench.read(name)
            assert seen == value & mask, f"{name}: wrote 0x{value:08x}, read 0x{seen:08x}, mask 0x{mask:08x}"
    await bench.write("CTRL", H.CTRL_ENABLE)
    assert await bench.read("CTRL") == H.CTRL_ENABLE, "CTRL.ENABLE does not read back"
    await bench.write("CTRL", 0)
    assert await bench.read("CTRL") == 0, "CTRL does not clear"
    bench.log.info("%d read-write registers checked", len(READ_WRITE))


@cocotb.test()
async def test_read_only_refused(dut):
    """Writes to read-only registers answer SLVERR and change nothing"""
    bench = EncBench(dut, seed=4)
    await bench.reset()
    before = await snapshot(bench)
    for name in READ_ONLY:
        resp = await bench.write_raw(REGISTERS[name], WHOLE)
        assert resp == Resp.SLVERR, f"write to {name} answered {Resp(resp).name}"
    after = await snapshot(bench)
    changed = [name for name in before if before[name] != after[name]]
    assert not changed, f"writes to read-only registers changed {changed}"


@cocotb.test()
async def test_unmapped_addresses(dut):
    """Unmapped addresses answer SLVERR, read 0 and change nothing"""
    bench = EncBench(dut, seed=5)
    await bench.reset()
    for name, mask in READ_WRITE.items():
        await bench.write(name, 0x5A5A_5A5A & mask)
    before = await snapshot(bench)
    for address in UNMAPPED:
        value, resp = await bench.read_raw(address)
        assert (value, resp) == (0, Resp.SLVERR), f"read of 0x{address:04x}: 0x{value:x} {Resp(resp).name}"
        resp = await bench.write_raw(address, WHOLE)
        assert resp == Resp.SLVERR, f"write to 0x{address:04x} answered {Resp(resp).name}"
    after = await snapshot(bench)
    changed = [name for name in before if before[name] != after[name]]
    assert not changed, f"unmapped writes changed {changed}"


async def try_push(bench, values):
    """Write values over the valid frame and push; returns (reason, frame id, INT_STATUS)"""
    for name, value in {**VALID, **values}.items():
        await bench.write(name, value)
    await bench.write("PUSH", H.PUSH_GO)
    pending = await bench.read("INT_STATUS")
    status = await bench.read("PUSH_STATUS")
    await bench.write("INT_STATUS", pending)
    return H.PUSH_REASON(status), H.PUSH_FRAME_ID(status), pending


async def empty_queue(bench):
    await bench.control(enable=0, abort=1)
    pending = await bench.wait_interrupt(H.INT_ABORT_DONE, timeout=10_000)
    assert pending & H.INT_ABORT_DONE
    assert (await bench.status())["QUEUE_LEVEL"] == 0, "abort while idle left frames queued"


def refusals():
    """(name, changed registers, expected reason)"""
    cases = [
        ("width 0", {"FRAME_WIDTH": 0}, "WIDTH"),
        ("width 8", {"FRAME_WIDTH": 8}, "WIDTH"),
        ("width 72", {"FRAME_WIDTH": 72}, "WIDTH"),
        ("width above MAX_WIDTH", {"FRAME_WIDTH": MAX_WIDTH + 16, "SRC_STRIDE": 8192, "REF_STRIDE": 8192,
                                   "REC_STRIDE": 8192}, "WIDTH"),
        ("height 14", {"FRAME_HEIGHT": 14}, "HEIGHT"),
        ("height 33", {"FRAME_HEIGHT": 33}, "HEIGHT"),
        ("height 2050", {"FRAME_HEIGHT": 2050}, "HEIGHT"),
        ("type 3", {"FRAME_TYPE": 3}, "TYPE"),
        ("QP 52", {"FRAME_QP": H.FRAME_QP_VALUE(52, 0)}, "QP"),
        ("QP 63", {"FRAME_QP": H.FRAME_QP_VALUE(63, 0)}, "QP"),
        ("chroma offset 13", {"FRAME_QP": H.FRAME_QP_VALUE(26, 13)}, "QP"),
        ("chroma offset -13", {"FRAME_QP": H.FRAME_QP_VALUE(26, -13)}, "QP"),
        ("log2 max frame num 3", {"FRAME_NUM": H.FRAME_NUM_VALUE(1, 3)}, "FRAME_NUM"),
        ("log2 max frame num 17", {"FRAME_NUM": H.FRAME_NUM_VALUE(1, 17)}, "FRAME_NUM"),
        ("frame_num 16 with log2 4", {"FRAME_NUM": H.FRAME_NUM_VALUE(16, 4)}, "FRAME_NUM"),
        ("IDR with frame_num 1", {"FRAME_TYPE": H.TYPE_IDR, "FRAME_NUM": H.FRAME_NUM_VALUE(1, 4)}, "FRAME_NUM"),
        ("SRC_LUMA off 64", {"SRC_LUMA": VALID["SRC_LUMA"] + 16}, "ALIGN"),
        ("SRC_CHROMA off 64", {"SRC_CHROMA": VALID["SRC_CHROMA"] + 32}, "ALIGN"),
        ("SRC_STRIDE off 64", {"SRC_STRIDE": 96}, "ALIGN"),
        ("REF_LUMA off 64 in a P frame", {"REF_LUMA": VALID["REF_LUMA"] + 1}, "ALIGN"),
        ("REF_CHROMA off 64 in a P frame", {"REF_CHROMA": VALID["REF_CHROMA"] + 48}, "ALIGN"),
        ("REF_STRIDE off 64 in a P frame", {"REF_STRIDE": 80}, "ALIGN"),
        ("REC_LUMA off 64", {"REC_LUMA": VALID["REC_LUMA"] + 8}, "ALIGN"),
        ("REC_CHROMA off 64", {"REC_CHROMA": VALID["REC_CHROMA"] + 4}, "ALIGN"),
        ("REC_STRIDE off 64", {"REC_STRIDE": 65}, "ALIGN"),
        ("SIDE_BASE off 64 with SIDE_ENABLE", {"SIDE_BASE": VALID["SIDE_BASE"] + 8}, "ALIGN"),
        ("OUT_BASE off 64", {"OUT_BASE": VALID["OUT_BASE"] + 16}, "ALIGN"),
        ("SRC_STRIDE below width", {"SRC_STRIDE": 0}, "STRIDE"),
        ("REF_STRIDE below width in a P frame", {"FRAME_WIDTH": 128, "SRC_STRIDE": 128, "REC_STRIDE": 128}, "STRIDE"),
        ("REC_STRIDE below width", {"REC_STRIDE": 0}, "STRIDE"),
        ("REC luma over REF luma", {"REC_LUMA": VALID["REF_LUMA"] + 64 * 47}, "OVERLAP"),
        ("REC luma over REF chroma", {"REC_LUMA": VALID["REF_CHROMA"] - 64 * 47}, "OVERLAP"),
        ("REC chroma over REF luma", {"REC_CHROMA": VALID["REF_LUMA"]}, "OVERLAP"),
        ("REC chroma over REF chroma", {"REC_CHROMA": VALID["REF_CHROMA"] + 64 * 23}, "OVERLAP"),
        ("OUT_SIZE 63", {"OUT_SIZE": 63}, "OUT_SIZE"),
        ("OUT_SIZE 0", {"OUT_SIZE": 0}, "OUT_SIZE"),
        # Several faults at once give the first reason of the table
        ("width and height", {"FRAME_WIDTH": 20, "FRAME_HEIGHT": 15}, "WIDTH"),
        ("height and type", {"FRAME_HEIGHT": 15, "FRAME_TYPE": 3}, "HEIGHT"),
        ("QP and alignment", {"FRAME_QP": 60, "OUT_BASE": 1}, "QP"),
        ("alignment and stride", {"SRC_STRIDE": 32}, "ALIGN"),
        ("stride and overlap", {"REC_STRIDE": 0, "REC_LUMA": VALID["REF_LUMA"]}, "STRIDE"),
        ("overlap and OUT_SIZE", {"REC_LUMA": VALID["REF_LUMA"], "OUT_SIZE": 1}, "OVERLAP"),
    ]
    return cases


def acceptances():
    """Pushes that look close to a refusal but must be accepted"""
    return [
        ("valid P frame", {}),
        ("width MAX_WIDTH", {"FRAME_WIDTH": MAX_WIDTH, "SRC_STRIDE": 4096, "REF_STRIDE": 4096, "REC_STRIDE": 4096,
                             "REC_LUMA": 0x100_0000, "REC_CHROMA": 0x180_0000}),
        ("height 2048", {"FRAME_HEIGHT": 2048, "REC_LUMA": 0x100_0000, "REC_CHROMA": 0x180_0000,
                                "REF_LUMA": 0x200_0000, "REF_CHROMA": 0x280_0000}),
        ("QP 51 and offsets -12", {"FRAME_QP": H.FRAME_QP_VALUE(51, -12)}),
        ("QP 0 and offset 12", {"FRAME_QP": H.FRAME_QP_VALUE(0, 12)}),
        ("log2 16 with the largest frame_num", {"FRAME_NUM": H.FRAME_NUM_VALUE(0xFFFF, 16)}),
        ("I frame with REF registers unaligned and overlapping",
         {"FRAME_TYPE": H.TYPE_I, "REF_LUMA": VALID["REC_LUMA"] + 1, "REF_STRIDE": 3, "REF_CHROMA": 5}),
        ("side base unaligned without SIDE_ENABLE", {"SIDE_CTRL": 0, "SIDE_BASE": 0x1234}),
        ("REC right after REF", {"REC_LUMA": VALID["REF_LUMA"] + 64 * 48, "REC_CHROMA": VALID["REF_CHROMA"] + 64 * 24}),
        ("REF right after REC", {"REF_LUMA": VALID["REC_LUMA"] + 64 * 48, "REF_CHROMA": VALID["REC_CHROMA"] + 64 * 24}),
        ("OUT_SIZE 64", {"OUT_SIZE": 64}),
        ("stride equal to width", {"FRAME_WIDTH": 64, "SRC_STRIDE": 64}),
        ("REF luma past 2^32 and REC luma at 0", {"REF_LUMA": 0xFFFF_FC00, "REC_LUMA": 0x0000_0000}),
    ]


@cocotb.test()
async def test_push_checks(dut):
    """Every refusal reason, their order, and pushes at the edge of each check"""
    bench = EncBench(dut, seed=6)
    await bench.reset()
    await bench.write("INT_ENABLE", H.INT_ALL)
    problems = []
    for index, (name, values, reason) in enumerate(refusals()):
        frame_id = 0x100 + index
        seen, frame, pending = await try_push(bench, {**values, "FRAME_ID": frame_id})
        bench.log.info("push %s: reason %d", name, seen)
        if seen != REASONS[reason]:
            problems.append(f"{name}: reason {seen}, expected {REASONS[reason]} ({reason})")
        if frame != frame_id:
            problems.append(f"{name}: PUSH_STATUS names frame {frame}")
        if not pending & H.INT_PUSH_REFUSED:
            problems.append(f"{name}: PUSH_REFUSED not set with the write response")
        if (await bench.status())["QUEUE_LEVEL"] != 0:
            problems.append(f"{name}: a refused push changed the queue")
            await empty_queue(bench)
    for index, (name, values) in enumerate(acceptances()):
        frame_id = 0x200 + index
        seen, frame, pending = await try_push(bench, {**values, "FRAME_ID": frame_id})
        bench.log.info("push %s: reason %d", name, seen)
        if seen != REASONS["OK"] or pending & H.INT_PUSH_REFUSED:
            problems.append(f"{name}: refused with reason {seen}")
        if frame != frame_id:
            problems.append(f"{name}: PUSH_STATUS names frame {frame}")
        level = (await bench.status())["QUEUE_LEVEL"]
        if seen == REASONS["OK"] and level != 1:
            problems.append(f"{name}: queue level {level} after an accepted push")
        await empty_queue(bench)

    # A write with bit 0 clear pushes nothing
    before = await bench.read("PUSH_STATUS")
    await bench.write("FRAME_ID", 0x3FF)
    await bench.write("PUSH", 0xFFFF_FFFE)
    if await bench.read("PUSH_STATUS") != before or (await bench.status())["QUEUE_LEVEL"]:
        problems.append("a PUSH write with bit 0 clear pushed")
    for line in problems:
        bench.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def test_full_queue(dut):
    """Two frames wait while ENABLE is clear, a third is refused FULL, and both run once enabled"""
    bench, rng, allocator = await open_bench(dut, 7)
    await bench.control(enable=0)
    first = texture(32, 32, 7)
    specs = [(regs(frame_type=IDR, width=32, height=32), first, None),
             (regs(frame_type=P_FRAME, frame_num=1, width=32, height=32), moved(first, 1, 0, 8), None),
             (regs(frame_type=I_FRAME, frame_num=2, width=32, height=32), first, None)]
    jobs = new_jobs(bench, allocator, specs)
    for job in jobs[:2]:
        assert await push(bench, job) == REASONS["OK"]
    status = await bench.status()
    assert status["QUEUE_LEVEL"] == 2 and not status["BUSY"], f"status with two frames queued: {status}"
    assert await push(bench, jobs[2]) == REASONS["FULL"], "a third push was not refused FULL"

    # FULL comes first even when another check fails too
    values = frame_registers(jobs[2])
    values["FRAME_WIDTH"] = 8
    reason, _ = await bench.push_values(values)
    assert reason == REASONS["FULL"], f"a full queue and a bad width gave reason {reason}"
    await ClockCycles(dut.clk, 2000)
    assert not bench.ar_starts, "a frame started while ENABLE was clear"

    bench.done_base = 0
    await bench.write("INT_STATUS", H.INT_ALL)
    collector = cocotb.start_soon(collect_records(bench, jobs))
    await bench.control(enable=1)
    while (await bench.status())["QUEUE_LEVEL"] == 2:
        await ClockCycles(dut.clk, 64)
    assert await push(bench, jobs[2]) == REASONS["OK"], "the push after a take was refused"
    await collector
    problems = [p for job in jobs for p in check_frame(bench, job)] + check_decoded(bench, jobs)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    bench.log.info("%s", ", ".join(describe(job) for job in jobs))


@cocotb.test()
async def test_interrupts(dut):
    """INT_STATUS bits are write-1-to-clear and irq follows INT_STATUS & INT_ENABLE"""
    bench = EncBench(dut, seed=9)
    await bench.reset()
    await try_push(bench, {"FRAME_WIDTH": 0})
    await bench.write("PUSH", H.PUSH_GO)
    await bench.control(enable=0, abort=1)
    await ClockCycles(dut.clk, 100)
    pending = await bench.read("INT_STATUS")
    assert pending == H.INT_PUSH_REFUSED | H.INT_ABORT_DONE, f"INT_STATUS 0x{pending:x}"
    for enable in range(16):
        await bench.write("INT_ENABLE", enable)
        await RisingEdge(dut.clk)
        await ReadOnly()
        expected = int(bool(pending & enable))
        assert int(dut.irq.value) == expected, f"irq {dut.irq.value} with INT_ENABLE 0x{enable:x}"
        await RisingEdge(dut.clk)
    await bench.write("INT_ENABLE", H.INT_ALL)
    await bench.write("INT_STATUS", H.INT_ABORT_DONE)
    assert await bench.read("INT_STATUS") == H.INT_PUSH_REFUSED, "W1C cleared the wrong bits"
    await bench.write("INT_STATUS", 0)
    assert await bench.read("INT_STATUS") == H.INT_PUSH_REFUSED, "writing 0 cleared a bit"
    await bench.write("INT_STATUS", H.INT_PUSH_REFUSED)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0, "irq stays high with INT_STATUS clear"


@cocotb.test()
async def test_done_record_kept_on_error(dut):
    """A frame that fails on a stream write leaves the done record of the frame before it"""
    bench, rng, allocator = await open_bench(dut, 11)
    jobs = new_jobs(bench, allocator, [
        (regs(frame_type=IDR, width=32, height=32), texture(32, 32, 11), None),
        (regs(frame_type=I_FRAME, frame_num=1, width=32, height=32), texture(32, 32, 12), None),
    ])
    first, failing = jobs
    assert len(failing.expected.stream) > 128, "the failing frame's stream is too short to reach the error"

    # Code the first frame to fill the done record
    await run_jobs(bench, [first])
    verify(bench, [first])
    record = await bench.done_record()

    # Fail the second frame's stream past its first beats
    rule = bench.dram.inject(failing.out_base + 64, failing.out_base + failing.out_size, Resp.SLVERR,
                             reads=False, writes=True)
    await bench.write("INT_STATUS", H.INT_ALL)
    assert await push(bench, failing) == REASONS["OK"], f"{describe(failing)} refused"
    pending = await bench.wait_interrupt(H.INT_FRAME_ERROR | H.INT_FRAME_DONE, timeout=400_000)
    assert pending & H.INT_FRAME_ERROR, f"INT_STATUS 0x{pending:x} without FRAME_ERROR"
    error = await bench.error_status()
    expected = {"STREAM": STREAMS["OUT"], "RESP": Resp.SLVERR, "OVERFLOW": False, "VALID": True,
                "FRAME_ID": failing.frame_id}
    assert error == expected, f"ERR_STATUS {error}, expected {expected}"
    after = await bench.done_record()
    bench.log.info("done record %s after %d error bursts, before %s", after, rule.hits, record)
    assert after == record, f"the failed frame changed the done record: {after}, before {record}"


@cocotb.test()
async def test_reset_first_cycle(dut):
    """A register read in the first cycle after reset, twice"""
    bench = EncBench(dut, seed=10)
    await bench.reset()
    for _ in range(2):
        value, resp, first = await bench.reset_with_access()
        assert first <= 1, f"the read started {first} cycles after the release"
        assert (value, resp) == (H.ID_VALUE, Resp.OKAY), f"first read: 0x{value:08x} {Resp(resp).name}"
        assert status_fields(await bench.read("STATUS")) == {"BUSY": False, "HALTED": False, "ABORTING": False,
                                                             "QUEUE_LEVEL": 0}
