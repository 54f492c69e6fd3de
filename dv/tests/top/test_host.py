# Register port, job ring and event queue tests

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402

from sqbtb import (  # noqa: E402
    EVQ_BASE, JOB_BASE, Client, DescFault, Descriptor, ErrorSource, EventType, Resp, Testbench,
)
from sqbtb import regs  # noqa: E402
from sqbtb.builds import expected_build  # noqa: E402

# Reset values of the readable registers
RESET_VALUES = {
    "CTRL": 0, "STATUS": 0, "INT_STATUS": 0, "INT_ENABLE": 0, "JOB_BASE": 0, "JOB_SIZE": 0,
    "JOB_PROD": 0, "JOB_CONS": 0, "JOB_FETCH": 0, "EVQ_BASE": 0, "EVQ_SIZE": 0, "EVQ_PROD": 0,
    "FRAME_THRESH": 0, "FRAME_COUNT": 0, "COAL_TIMEOUT": 0, "RETRY": 64, "WT_BASE": 0,
    "CAND_THRESH": 0, "LAST_ERROR": 0, "DBG_ADDR": 0, "PERF_TOTAL": 0, "PERF_ISSUE": 0,
    "PERF_STALL_WEIGHT": 0, "PERF_STALL_INPUT": 0, "PERF_STALL_CREDIT": 0, "PERF_STALL_BANK": 0,
    "PERF_MAX_GAP": 0, "PERF_LAYERS": 0,
}

# Read-write registers with the bits that hold a value
WRITABLE = {
    "INT_ENABLE": 0xF, "JOB_BASE": 0xFFFFFFE0, "JOB_SIZE": 0x1FF, "JOB_PROD": 0xFF,
    "EVQ_BASE": 0xFFFFFFF0, "EVQ_SIZE": 0x1FFF, "FRAME_THRESH": 0xFFFF, "COAL_TIMEOUT": 0xFFFFFFFF,
    "RETRY": 0xFFFF, "WT_BASE": 0xFFFFFFFF, "CAND_THRESH": 0xFFFF, "DBG_ADDR": 0xFFFF,
}

# Patterns that the write guards accept, in an order that keeps JOB_PROD below JOB_SIZE and only
# moves it on, because a step back would post more jobs than the ring holds
GUARDED_PATTERNS = {
    "JOB_SIZE": (0xFFFFFF00, 0xA5A5A402, 0x00000100),
    "JOB_PROD": (0xFFFFFF00, 0xA5A5A5A5, 0xFFFFFFFF),
    "EVQ_SIZE": (0xFFFFF000, 0xA5A5A002, 0x00001000),
    "RETRY": (0xFFFFFFFF, 0xA5A5A5A5, 0x00010001),
}

UNMAPPED = (0x005C, 0x0060, 0x007C, 0x00A0, 0x00FC, 0x0200, 0x0FFC, 0x1400, 0x1FFC, 0x4000, 0x8000,
            0xFFFC)

BAD_DESCRIPTORS = (
    (Descriptor(width=0, height=8), DescFault.WIDTH),
    (Descriptor(width=641, height=8), DescFault.WIDTH),
    (Descriptor(width=8, height=0), DescFault.HEIGHT),
    (Descriptor(width=8, height=1024), DescFault.HEIGHT),
    (Descriptor(width=8, height=8, table_start=64), DescFault.TABLE_START),
    (Descriptor(width=8, height=8, cand_base=0x30020), DescFault.CAND_ALIGN),
    (Descriptor(width=0, height=0, table_start=70, cand_base=4), DescFault.WIDTH),
)


def bad(fault=DescFault.WIDTH):
    for descriptor, code in BAD_DESCRIPTORS:
        if code == fault:
            return Descriptor(**vars(descriptor))
    raise ValueError(fault)


def check_error_event(entry, index, source, resp=0, fault=0):
    assert entry.type == EventType.JOB_ERROR, f"expected a job error, got {entry}"
    assert entry.index == index, f"expected job {index}, got {entry}"
    assert entry.source == source, f"expected source {source}, got {entry}"
    assert entry.resp == resp, f"expected resp {resp}, got {entry}"
    assert entry.fault == fault, f"expected fault {fault}, got {entry}"


@cocotb.test()
async def register_reset_values(dut):
    """Every register reads its reset value, then holds what is written."""
    tb = Testbench(dut)
    tb.watchdog(20000)
    await tb.reset()

    tb.log.info("reading ID and BUILD")
    assert await tb.regs.read("ID") == regs.BLOCK_ID
    build = await tb.build()
    assert build == expected_build(), f"BUILD reads {build}, expected {expected_build()}"

    tb.log.info("reading reset values")
    wrong = {}
    for name, value in RESET_VALUES.items():
        seen = await tb.regs.read(name)
        if seen != value:
            wrong[name] = hex(seen)
    assert not wrong, f"registers off their reset values: {wrong}"

    tb.log.info("writing and reading back the read-write registers")
    for name, mask in WRITABLE.items():
        for pattern in GUARDED_PATTERNS.get(name, (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0)):
            await tb.regs.write(name, pattern)
            seen = await tb.regs.read(name)
            assert seen == pattern & mask, f"{name} wrote 0x{pattern:08x}, read 0x{seen:08x}"
    await tb.regs.write("LAST_ERROR", 0x12345678)
    assert await tb.regs.read("LAST_ERROR") == 0, "a write to LAST_ERROR must clear it"

    # Empty the ring with a soft reset, so that ENABLE below starts no job
    tb.log.info("soft reset to empty the ring, then small queues")
    await tb.regs.control(enable=0, SOFT_RESET=1)
    while (await tb.regs.status())["SOFT_RESET"]:
        await tb.cycles(8)
    assert await tb.regs.read("JOB_PROD") == 0, "the soft reset kept JOB_PROD"
    await tb.regs.write("JOB_SIZE", 2)
    await tb.regs.write("EVQ_SIZE", 2)

    tb.log.info("read-only registers ignore writes")
    for name in ("ID", "BUILD", "JOB_CONS", "JOB_FETCH", "EVQ_PROD", "FRAME_COUNT", "PERF_TOTAL"):
        before = await tb.regs.read(name)
        resp = await tb.regs.write_raw(regs.REGISTERS[name], 0x12345678)
        assert resp == Resp.OKAY, f"write to {name} answered {resp}"
        assert await tb.regs.read(name) == before, f"{name} changed on a write"

    tb.log.info("CTRL pulses read as 0")
    await tb.regs.write("CTRL", 0x0)
    assert await tb.regs.read("CTRL") == 0
    await tb.regs.write("CTRL", 0x1)
    assert await tb.regs.read("CTRL") == 1
    await tb.regs.write("CTRL", 0x0)

    tb.log.info("tables hold what is written")
    for entry in (0, 17, 63):
        words = [(0x1111 * (entry + 1) + 0x01010101 * w) & 0xFFFFFFFF for w in range(4)]
        await tb.regs.write_entry(entry, words)
        assert await tb.regs.read_entry(entry) == words
    for index, value in ((0, 0x1FFFF), (1000, 0x08001), (2047, 0x17FFF)):
        await tb.regs.write_threshold(index, value & 0xFFFF, value >> 16)
        assert await tb.regs.read_threshold(index) & 0x1FFFF == value
    tb.check_axi()


@cocotb.test()
async def unmapped_slverr(dut):
    """Reads and writes of unmapped addresses answer SLVERR and change nothing."""
    tb = Testbench(dut)
    tb.watchdog(20000)
    await tb.reset()
    await tb.regs.write("WT_BASE", 0x13572468)
    for address in UNMAPPED:
        tb.log.info("probing 0x%04x", address)
        _, resp = await tb.regs.read_raw(address)
        assert resp == Resp.SLVERR, f"read of 0x{address:04x} answered {Resp(resp).name}"
        resp = await tb.regs.write_raw(address, 0xFFFFFFFF)
        assert resp == Resp.SLVERR, f"write of 0x{address:04x} answered {Resp(resp).name}"
    assert await tb.regs.read("WT_BASE") == 0x13572468
    assert await tb.regs.read("ID") == regs.BLOCK_ID


@cocotb.test()
async def bad_descriptors(dut):
    """Each descriptor fault gives one job-error event, and the ring moves on without a halt."""
    tb = Testbench(dut)
    tb.watchdog(200000)
    await tb.start()
    descriptors = [d for d, _ in BAD_DESCRIPTORS]
    indices = await tb.jobs.post(*descriptors)
    entries = await tb.events.wait(len(descriptors))
    for entry, index, (_, fault) in zip(entries, indices, BAD_DESCRIPTORS):
        check_error_event(entry, index, ErrorSource.DESC_CHECK, 0, fault)
    await tb.cycles(200)
    status = await tb.regs.status()
    assert status["HALTED"] == 0 and status["BUSY"] == 0, f"status after bad descriptors: {status}"
    assert await tb.regs.read("JOB_CONS") == len(descriptors)
    assert await tb.regs.read("JOB_FETCH") == len(descriptors)
    assert await tb.regs.field("INT_STATUS", "ERROR") == 1
    assert tb.events.peek().valid == 0, "an extra event was written"
    tb.check_axi()


@cocotb.test()
async def descriptor_decerr(dut):
    """DECERR on a descriptor read: job-error event, halt until abort, then the next job."""
    tb = Testbench(dut)
    tb.watchdog(200000)
    await tb.start()
    slot = tb.jobs.slot_address(0)
    rule = tb.dram.inject(slot, slot + 32, Resp.DECERR)
    await tb.jobs.post(bad(DescFault.HEIGHT))
    (entry,) = await tb.events.wait(1)
    check_error_event(entry, 0, ErrorSource.DESC_READ, Resp.DECERR)
    assert rule.hits >= 1, "the descriptor read never met the error"
    last_error = await tb.regs.read("LAST_ERROR")
    tb.log.info("LAST_ERROR 0x%08x", last_error)

    tb.log.info("the next job waits while halted")
    tb.dram.clear_errors()
    await tb.jobs.post(bad(DescFault.WIDTH))
    await tb.cycles(2000)
    status = await tb.regs.status()
    assert status["HALTED"] == 1, f"not halted after a descriptor read error: {status}"
    assert tb.events.peek().valid == 0, "a job ran while halted"

    tb.log.info("abort clears the halt")
    await tb.regs.abort()
    (entry,) = await tb.events.wait(1)
    check_error_event(entry, 1, ErrorSource.DESC_CHECK, 0, DescFault.WIDTH)
    assert (await tb.regs.status())["HALTED"] == 0
    assert await tb.regs.read("JOB_CONS") == 2
    tb.check_axi()


@cocotb.test()
async def event_queue_wrap(dut):
    """Events fill a four-slot queue twice over, the last slot carries wrap, none is lost."""
    tb = Testbench(dut)
    tb.watchdog(300000)
    await tb.start(event_queue=4)
    faults = [DescFault.WIDTH, DescFault.HEIGHT, DescFault.TABLE_START, DescFault.CAND_ALIGN] * 3
    entries = []
    for n, fault in enumerate(faults):
        await tb.jobs.post(bad(fault))
        entries += await tb.events.wait(1)
        produced = await tb.regs.read("EVQ_PROD")
        assert produced == (n + 1) % 4, f"EVQ_PROD {produced} after {n + 1} events"
    for n, (entry, fault) in enumerate(zip(entries, faults)):
        check_error_event(entry, n % 16, ErrorSource.DESC_CHECK, 0, fault)
        assert entry.wrap == (1 if n % 4 == 3 else 0), f"event {n} wrap {entry.wrap}"
    assert [slot for slot, _, _ in tb.events.written] == [n % 4 for n in range(12)]
    assert not tb.events.overwrites
    tb.check_axi()


@cocotb.test()
async def event_queue_overflow_retry(dut):
    """A valid slot raises overflow, the writer retries after RETRY, and no event is lost."""
    tb = Testbench(dut)
    tb.watchdog(300000)
    await tb.start(event_queue=2, retry=100)
    await tb.jobs.post(bad(), bad(), bad(DescFault.HEIGHT))
    await tb.cycles(3000)
    assert tb.events.peek(0).valid and tb.events.peek(1).valid, "first two events missing"
    status = await tb.regs.status()
    assert status["EVQ_OVERFLOW"] == 1, f"no overflow with a full queue: {status}"
    assert await tb.regs.field("INT_STATUS", "EVQ_OVERFLOW") == 1
    assert int(dut.irq.value) == 1, "irq low with overflow enabled"
    slot_reads = len(tb.dram.reads_in(EVQ_BASE, EVQ_BASE + 16))
    tb.log.info("slot reads while full: %d", slot_reads)
    assert slot_reads >= 3, "the writer did not retry the slot read"

    tb.log.info("firmware drains the queue")
    entries = await tb.events.wait(3)
    for n, entry in enumerate(entries):
        check_error_event(entry, n, ErrorSource.DESC_CHECK, 0,
                          DescFault.HEIGHT if n == 2 else DescFault.WIDTH)
    await tb.cycles(300)
    assert (await tb.regs.status())["EVQ_OVERFLOW"] == 0
    assert not tb.events.overwrites
    await tb.regs.clear_interrupts()
    assert await tb.regs.read("INT_STATUS") == 0
    assert int(dut.irq.value) == 0
    tb.check_axi()


@cocotb.test()
async def full_queue_while_coalescing_expires(dut):
    """The coalescing timeout fires while the writer waits on a full queue, and nothing is lost."""
    tb = Testbench(dut)
    tb.watchdog(300000)
    await tb.start(event_queue=2, frame_thresh=3, timeout=1000, retry=50)
    await tb.regs.write("INT_ENABLE", 1 << regs.FIELDS["INT_STATUS"]["FRAME"][0])
    await tb.jobs.post(bad(), bad(), bad(), bad())
    await tb.cycles(1200)
    assert await tb.regs.read("FRAME_COUNT") == 1, "two events should have counted"
    tb.log.info("two events written, the third waits on a valid slot")
    await tb.cycles(1800)
    assert (await tb.regs.status())["EVQ_OVERFLOW"] == 1
    assert await tb.regs.field("INT_STATUS", "FRAME") == 1, "coalescing timeout did not raise FRAME"
    assert int(dut.irq.value) == 1
    assert await tb.regs.read("FRAME_COUNT") == 3, "count not reloaded by the timeout"
    await tb.regs.clear_interrupts()

    entries = await tb.events.wait(4)
    assert [e.index for e in entries] == [0, 1, 2, 3]
    await tb.cycles(100)
    assert await tb.regs.read("FRAME_COUNT") == 1
    assert await tb.regs.field("INT_STATUS", "FRAME") == 0
    await tb.cycles(1200)
    assert await tb.regs.field("INT_STATUS", "FRAME") == 1, "no timeout after the late events"
    assert await tb.regs.read("FRAME_COUNT") == 3
    assert not tb.events.overwrites
    tb.check_axi()


async def event_fault(tb, reads):
    """Fail the first slot read or event write, then restart the queue."""
    kind = "slot read" if reads else "event write"
    rule = tb.dram.inject(EVQ_BASE, EVQ_BASE + 4 * tb.events.size, Resp.SLVERR, reads=reads,
                          writes=not reads, count=1)
    await tb.jobs.post(bad(DescFault.HEIGHT), bad(DescFault.TABLE_START))
    await tb.cycles(3000)
    assert rule.hits == 1, f"the {kind} never met the error"
    status = await tb.regs.status()
    assert status["EVQ_STOPPED"] == 1, f"writer not stopped after a {kind} error: {status}"
    assert await tb.regs.field("INT_STATUS", "EVQ_FAULT") == 1
    last_error = await tb.regs.read("LAST_ERROR")
    assert regs.get_field("LAST_ERROR", "SET", last_error) == 1
    assert regs.get_field("LAST_ERROR", "INDEX", last_error) == 0
    assert regs.get_field("LAST_ERROR", "CLIENT", last_error) == (Client.SLOT if reads else Client.EVENT)
    assert regs.get_field("LAST_ERROR", "RESP", last_error) == Resp.SLVERR
    assert tb.events.peek(0).valid == 0

    tb.log.info("firmware reinitializes the queue and restarts it")
    await tb.regs.write("LAST_ERROR", 0)
    assert await tb.regs.read("LAST_ERROR") == 0
    await tb.events.setup()
    await tb.regs.control(enable=1, EVQ_RESTART=1)
    entries = await tb.events.wait(2)
    check_error_event(entries[0], 0, ErrorSource.DESC_CHECK, 0, DescFault.HEIGHT)
    check_error_event(entries[1], 1, ErrorSource.DESC_CHECK, 0, DescFault.TABLE_START)
    assert (await tb.regs.status())["EVQ_STOPPED"] == 0
    await tb.cycles(300)
    assert tb.events.peek().valid == 0, "an event was duplicated"
    tb.check_axi()


@cocotb.test()
async def event_write_error_restart(dut):
    """SLVERR on an event write stops the writer with the event kept until restart."""
    tb = Testbench(dut)
    tb.watchdog(300000)
    await tb.start()
    await event_fault(tb, reads=False)


@cocotb.test()
async def slot_read_error_restart(dut):
    """SLVERR on an event slot read stops the writer with the event kept until restart."""
    tb = Testbench(dut)
    tb.watchdog(300000)
    await tb.start()
    await event_fault(tb, reads=True)


@cocotb.test()
async def abort_while_idle(dut):
    """Abort with no job running posts nothing and changes no index."""
    tb = Testbench(dut)
    tb.watchdog(100000)
    await tb.start()
    await tb.regs.abort()
    await tb.cycles(2000)
    assert tb.events.peek(0).valid == 0, "abort while idle posted an event"
    assert not tb.dram.writes, "abort while idle wrote to memory"
    assert await tb.regs.read("JOB_CONS") == 0
    status = await tb.regs.status()
    assert status["BUSY"] == 0 and status["HALTED"] == 0

    tb.log.info("the next job is served normally")
    await tb.jobs.post(bad())
    (entry,) = await tb.events.wait(1)
    check_error_event(entry, 0, ErrorSource.DESC_CHECK, 0, DescFault.WIDTH)
    await tb.cycles(500)
    assert tb.events.peek().valid == 0
    tb.check_axi()


@cocotb.test()
async def abort_around_handover(dut):
    """Abort written at every offset around a completion gives exactly one event per job."""
    tb = Testbench(dut)
    tb.watchdog(600000)
    await tb.start(event_queue=64)
    for offset in range(0, 400, 7):
        index = tb.jobs.producer
        post = cocotb.start_soon(tb.jobs.post(bad()))
        await tb.cycles(offset)
        await tb.regs.abort()
        await post
        (entry,) = await tb.events.wait(1)
        check_error_event(entry, index, ErrorSource.DESC_CHECK, 0, DescFault.WIDTH)
        await tb.cycles(200)
        assert tb.events.peek().valid == 0, f"abort at offset {offset} added an event"
        assert (await tb.regs.status())["HALTED"] == 0
    tb.check_axi()


@cocotb.test()
async def stale_slot_not_fetched(dut):
    """A ring slot past the producer index is never read, whatever it holds."""
    tb = Testbench(dut)
    tb.watchdog(200000)
    await tb.start(job_ring=8)
    await tb.jobs.post(bad(), bad(), bad(), bad())
    await tb.events.wait(4)
    tb.jobs.place(bad(DescFault.TABLE_START), index=4)
    await tb.cycles(2000)
    low = tb.jobs.slot_address(4)
    assert not tb.dram.reads_in(low, low + 32), "slot 4 read before it was posted"
    assert await tb.regs.read("JOB_FETCH") == 4
    assert tb.events.peek().valid == 0

    tb.log.info("posting slot 4")
    await tb.jobs.post(bad(DescFault.HEIGHT))
    (entry,) = await tb.events.wait(1)
    check_error_event(entry, 4, ErrorSource.DESC_CHECK, 0, DescFault.HEIGHT)

    tb.log.info("wrapping the ring")
    for _ in range(5):
        await tb.jobs.post(bad(DescFault.CAND_ALIGN))
    entries = await tb.events.wait(5)
    assert [e.index for e in entries] == [5, 6, 7, 0, 1]
    tb.check_axi()


@cocotb.test()
async def reset_mid_traffic(dut):
    """rst_n in the middle of descriptor and event traffic, then an access in the first cycle."""
    tb = Testbench(dut, read_latency=40)
    tb.watchdog(300000)
    await tb.start()
    await tb.jobs.post(*[bad() for _ in range(10)])
    await tb.cycles(350)
    tb.log.info("asserting rst_n with %d reads and %d writes seen", len(tb.dram.reads),
                len(tb.dram.writes))

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(6):
        await RisingEdge(dut.clk)
    tb.check_quiet_in_reset()

    tb.log.info("a read is waiting when rst_n rises")
    read = cocotb.start_soon(tb.regs.read_raw(regs.REGISTERS["ID"]))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    released = tb.cycle
    while str(dut.s_axil_arvalid.value) != "1":
        await RisingEdge(dut.clk)
    tb.log.info("arvalid seen %d cycles after release", tb.cycle - released)
    value, resp = await read
    assert resp == Resp.OKAY and value == regs.BLOCK_ID, f"first read got 0x{value:08x} {resp}"
    tb.check_known()

    tb.log.info("registers are back at reset")
    for name in ("CTRL", "STATUS", "JOB_BASE", "JOB_PROD", "JOB_CONS", "EVQ_PROD", "INT_STATUS"):
        assert await tb.regs.read(name) == RESET_VALUES[name], f"{name} not reset"

    tb.log.info("the block works again")
    reads_before = len(tb.dram.reads)
    await tb.configure()
    await tb.regs.control(enable=1)
    await tb.jobs.post(bad(DescFault.HEIGHT))
    (entry,) = await tb.events.wait(1)
    check_error_event(entry, 0, ErrorSource.DESC_CHECK, 0, DescFault.HEIGHT)
    assert len(tb.dram.reads) > reads_before
    tb.check_axi()


@cocotb.test()
async def write_in_first_cycle_after_reset(dut):
    """A register write presented as rst_n rises lands."""
    tb = Testbench(dut)
    tb.watchdog(50000)
    await tb.reset()
    await tb.regs.write("WT_BASE", 0x11110000)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    write = cocotb.start_soon(tb.regs.write_raw(regs.REGISTERS["WT_BASE"], 0x22220000))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    resp = await write
    assert resp == Resp.OKAY
    assert await tb.regs.read("WT_BASE") == 0x22220000
