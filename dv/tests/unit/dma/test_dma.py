"""DMA unit: ordering, splitting, errors, flush, quiesce and reset against a Python model"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from dma_bench import DmaBench, JOB_CLIENTS
from dma_memory import BEAT, DECERR, SLVERR

# Address map of the bench, one region per client
REGIONS = {
    "desc": (0x000000, 0x010000),
    "slot": (0x010000, 0x020000),
    "luma": (0x020000, 0x060000),
    "wt": (0x060000, 0x0A0000),
    "event": (0x100000, 0x110000),
    "cand": (0x110000, 0x120000),
}
FULL = (1 << BEAT) - 1


def region_of(address):
    for name, (low, high) in REGIONS.items():
        if low <= address < high:
            return name
    return None


def random_read(rng, name, beats):
    low, high = REGIONS[name]
    start = rng.randrange(low, high - BEAT * beats, BEAT)
    return start, beats


def random_words(rng, count):
    return [rng.getrandbits(128) for _ in range(count)]


async def start(dut, seed, **kwargs):
    bench = DmaBench(dut, seed=seed, **kwargs)
    for name in ("desc", "slot", "luma", "wt"):
        bench.fill(*REGIONS[name])
    await bench.reset()
    return bench


def post_mixed(bench, rng, counts):
    """Queue random requests on every client"""
    for _ in range(counts.get("desc", 0)):
        bench.read("desc", *random_read(rng, "desc", 2))
    for _ in range(counts.get("slot", 0)):
        bench.read("slot", *random_read(rng, "slot", 1))
    for _ in range(counts.get("luma", 0)):
        bench.read("luma", *random_read(rng, "luma", rng.randint(1, 120)))
    for _ in range(counts.get("wt", 0)):
        bench.read("wt", *random_read(rng, "wt", rng.choice([1, 15, 17, 288, rng.randint(1, 600)])))
    event_low = REGIONS["event"][0]
    for index in range(counts.get("event", 0)):
        slot = rng.randrange(4)
        bench.write("event", event_low + BEAT * index, [rng.getrandbits(128)], [0xF << (4 * slot)])
    cand_low = REGIONS["cand"][0]
    for index in range(counts.get("cand", 0)):
        bench.write("cand", cand_low + 64 * index, random_words(rng, 4))


@cocotb.test()
async def random_traffic(dut):
    """Every client at once with 120-cycle reads and random stalls on all five channels"""
    rng = random.Random(11)
    bench = await start(dut, seed=11)
    bench.mem.stall(r=0.3, b=0.3, ar=0.2, aw=0.2, w=0.2)
    bench.request_gap = 0.3
    post_mixed(bench, rng, {"desc": 12, "slot": 12, "luma": 30, "wt": 14, "event": 24, "cand": 24})
    dut._log.info("posted mixed traffic, waiting for completion")
    await bench.drain()
    dut._log.info("reads: %s", {n: c.completed for n, c in bench.readers.items()})
    dut._log.info("writes: %s, peak reads outstanding %d",
                  {n: c.completed for n, c in bench.writers.items()}, bench.max_outstanding)
    bench.check_memory(*REGIONS["event"])
    bench.check_memory(*REGIONS["cand"])
    if bench.max_outstanding != 8:
        bench.fail(f"peak reads outstanding {bench.max_outstanding}, expected 8")
    for name, client in bench.readers.items():
        if client.completed != client.accepted or client.completed == 0:
            bench.fail(f"{name}: {client.completed} of {client.accepted} requests completed")
    bench.finish()


@cocotb.test()
async def split_at_page(dut):
    """Requests that start just below a 4 KiB boundary split there and at 16 beats"""
    bench = await start(dut, seed=3)
    bench.mem.stall(r=0.3)
    low = REGIONS["wt"][0]
    cases = [(low + 0x1000 - BEAT, 2), (low + 0x2000 - 5 * BEAT, 40), (low + 0x3000, 16),
             (low + 0x4000 - 16 * BEAT, 17), (low + 0x5000 - 3 * BEAT, 1023)]
    for address, beats in cases:
        bench.read("wt", address, beats)
    await bench.drain()
    expected = []
    for address, beats in cases:
        while beats:
            burst = min(beats, 16, (0x1000 - address % 0x1000) // BEAT)
            expected.append((address, burst))
            address += BEAT * burst
            beats -= burst
    seen = [(address, beats) for _, address, beats in bench.mem.ar_log]
    dut._log.info("%d bursts issued for %d requests", len(seen), len(cases))
    if seen != expected:
        bench.fail(f"bursts {seen[:6]} ... differ from {expected[:6]} ...")
    bench.finish()


@cocotb.test()
async def priority(dut):
    """With the address channel held, bursts leave in client priority order"""
    bench = await start(dut, seed=5)
    bench.mem.read_if.ar_channel.pause = True
    bench.read("wt", REGIONS["wt"][0], 40)
    bench.read("luma", REGIONS["luma"][0], 33)
    bench.read("slot", REGIONS["slot"][0], 1)
    bench.read("desc", REGIONS["desc"][0], 2)
    await ClockCycles(dut.clk, 20)
    bench.mem.read_if.ar_channel.pause = False
    await ClockCycles(dut.clk, 40)
    # A descriptor read posted while a long weight request splits goes ahead of its remainder
    bench.read("wt", REGIONS["wt"][0] + 0x8000, 600)
    await ClockCycles(dut.clk, 30)
    bench.read("desc", REGIONS["desc"][0] + 0x100, 2)
    await bench.drain()
    order = [region_of(address) for _, address, _ in bench.mem.ar_log]
    dut._log.info("burst order: %s", " ".join(order[:12]))
    first = ["desc", "slot", "luma", "luma", "luma", "wt", "wt", "wt"]
    if order[:8] != first:
        bench.fail(f"first bursts {order[:8]}, expected {first}")
    late = order.index("desc", 2)
    if "wt" not in order[late + 1:]:
        bench.fail("descriptor read waited for the whole weight request")
    bench.finish()


@cocotb.test()
async def write_priority(dut):
    """Event writes go ahead of candidate writes offered in the same cycle"""
    rng = random.Random(7)
    bench = await start(dut, seed=7)
    bench.mem.write_if.aw_channel.pause = True
    event_low = REGIONS["event"][0]
    cand_low = REGIONS["cand"][0]
    for index in range(3):
        bench.write("cand", cand_low + 64 * index, random_words(rng, 4))
        bench.write("event", event_low + BEAT * index, [rng.getrandbits(128)], [FULL])
    await ClockCycles(dut.clk, 20)
    bench.mem.write_if.aw_channel.pause = False
    await bench.drain()
    order = [region_of(address) for _, address, _ in bench.mem.aw_log]
    dut._log.info("write order: %s", " ".join(order))
    if order[:3] != ["event"] * 3:
        bench.fail(f"write order {order}, events first expected")
    bench.check_memory(event_low, event_low + 0x40)
    bench.check_memory(cand_low, cand_low + 0xC0)
    bench.finish()


@cocotb.test()
async def flush_drops_unsent_write(dut):
    """A candidate write held behind eight unanswered writes is dropped by flush, the rest finish"""
    rng = random.Random(9)
    bench = await start(dut, seed=9)
    bench.mem.write_if.b_channel.queue_occupancy_limit = 32
    bench.mem.write_if.aw_channel.queue_occupancy_limit = 32
    bench.mem.write_if.b_channel.pause = True
    cand_low = REGIONS["cand"][0]
    for index in range(12):
        bench.write("cand", cand_low + 64 * index, random_words(rng, 4))
    for _ in range(400):
        await ClockCycles(dut.clk, 1)
        if len(bench.mem.aw_log) >= 8:
            break
    await ClockCycles(dut.clk, 20)
    cand = bench.writers["cand"]
    dut._log.info("%d writes issued, %d accepted, flushing", len(bench.mem.aw_log), cand.accepted)
    if len(bench.mem.aw_log) != 8 or cand.accepted != 9:
        bench.fail(f"{len(bench.mem.aw_log)} writes issued and {cand.accepted} accepted, "
                   "expected 8 and 9")
    bench.set_flush(True)
    await ClockCycles(dut.clk, 4)
    bench.mem.write_if.b_channel.pause = False
    for _ in range(400):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.dma_idle.value):
            break
    await ClockCycles(dut.clk, 4)
    issued = {address for _, address, _ in bench.mem.aw_log}
    if len(issued) != 8:
        bench.fail(f"{len(issued)} writes issued, the held one should have been dropped")
    if cand.completed != 8:
        bench.fail(f"{cand.completed} candidate completions, expected 8")
    leftover = [entry[1] for entry in cand.dones]
    if leftover != [cand_low + 64 * 8]:
        bench.fail(f"owed completions {leftover}")
    cand.dones.clear()
    bench.set_flush(False)
    bench.write("cand", cand_low + 0x400, random_words(rng, 4))
    await bench.drain()
    bench.check_memory(cand_low, cand_low + 0x440)
    bench.finish()


@cocotb.test()
async def read_errors(dut):
    """SLVERR and DECERR on every read client, mid-burst and across bursts"""
    rng = random.Random(21)
    bench = await start(dut, seed=21)
    bench.mem.stall(r=0.3, ar=0.1)
    faults = {
        "desc": [(0x100 + BEAT, 0x100 + 2 * BEAT, SLVERR), (0x200, 0x210, DECERR)],
        "slot": [(0x300, 0x310, DECERR), (0x400, 0x410, SLVERR)],
        "luma": [(0x1000 + 5 * BEAT, 0x1000 + 7 * BEAT, SLVERR),
                 (0x1000 + 20 * BEAT, 0x1000 + 21 * BEAT, DECERR)],
        "wt": [(0x2000 + 3 * BEAT, 0x2000 + 40 * BEAT, DECERR),
               (0x2000 + 100 * BEAT, 0x2000 + 101 * BEAT, SLVERR)],
    }
    for name, ranges in faults.items():
        base = REGIONS[name][0]
        for low, high, resp in ranges:
            bench.mem.faults.add(base + low, base + high, resp)
    for name, ranges in faults.items():
        base = REGIONS[name][0]
        for low, _, _ in ranges:
            start_address = base + (low & ~0xFF)
            beats = 2 if name == "desc" else (1 if name == "slot" else 128)
            if name == "slot":
                start_address = base + low
            bench.read(name, start_address, beats)
            bench.read(name, *random_read(rng, name, 2 if name == "desc" else 1))
    await bench.drain()
    for name, client in bench.readers.items():
        dut._log.info("%s: %d requests, %d beats delivered", name, client.completed,
                      client.delivered)
    bench.finish()


@cocotb.test()
async def write_errors(dut):
    """SLVERR and DECERR on event and candidate writes, with the error port for candidates only"""
    rng = random.Random(31)
    bench = await start(dut, seed=31)
    bench.mem.stall(b=0.3, w=0.2)
    event_low = REGIONS["event"][0]
    cand_low = REGIONS["cand"][0]
    bench.mem.faults.add(event_low + 0x40, event_low + 0x50, SLVERR)
    bench.mem.faults.add(event_low + 0x80, event_low + 0x90, DECERR)
    bench.mem.faults.add(cand_low + 0x100 + 2 * BEAT, cand_low + 0x100 + 3 * BEAT, DECERR)
    bench.mem.faults.add(cand_low + 0x200, cand_low + 0x240, SLVERR)
    for index in range(16):
        bench.write("event", event_low + BEAT * index, [rng.getrandbits(128)], [FULL])
    for index in range(16):
        bench.write("cand", cand_low + 64 * index, random_words(rng, 4))
    await bench.drain()
    bench.check_memory(event_low, event_low + 0x100)
    bench.check_memory(cand_low, cand_low + 0x400)
    bench.finish()


@cocotb.test()
async def flush_in_flight(dut):
    """Flush with job bursts in flight: job data discarded, other clients unaffected"""
    rng = random.Random(41)
    bench = await start(dut, seed=41)
    bench.mem.stall(r=0.3, b=0.3, aw=0.2)
    for round_index in range(3):
        dut._log.info("round %d: job and control traffic, then flush", round_index)
        post_mixed(bench, rng, {"desc": 6, "slot": 6, "luma": 10, "wt": 4, "event": 6, "cand": 10})
        await ClockCycles(dut.clk, rng.randint(150, 600))
        bench.set_flush(True)
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            waited += 1
            if int(dut.dma_idle.value):
                break
            if waited > 5000:
                bench.fail("dma_idle never rose during flush")
                break
        dut._log.info("dma_idle after %d cycles of flush", waited)
        await ClockCycles(dut.clk, rng.randint(1, 20))
        cand = bench.writers["cand"]
        issued = {address for _, address, _ in bench.mem.aw_log}
        kept = [entry for entry in cand.dones if entry[1] in issued]
        dropped = [entry for entry in cand.dones if entry[1] not in issued]
        if kept:
            bench.fail(f"{len(kept)} issued candidate writes without completion after flush")
        cand.dones.clear()
        for _ in dropped:
            if cand.errors:
                cand.errors.pop()
        bench.set_flush(False)
        await bench.drain()
    dut._log.info("after the flushes: job traffic alone")
    post_mixed(bench, rng, {"luma": 10, "wt": 4, "cand": 6})
    await bench.drain()
    bench.check_memory(*REGIONS["event"])
    for name in ("desc", "slot"):
        client = bench.readers[name]
        if client.completed != client.accepted:
            bench.fail(f"{name}: {client.completed} of {client.accepted} completed across flushes")
    bench.finish()


@cocotb.test()
async def quiesce_then_reset(dut):
    """Quiesce stops new work, finishes issued bursts and reaches axi_idle; reset then restarts"""
    rng = random.Random(51)
    bench = await start(dut, seed=51, memory_reset=False)
    bench.mem.stall(r=0.3, b=0.3)
    post_mixed(bench, rng, {"desc": 6, "slot": 6, "luma": 10, "wt": 6, "event": 8, "cand": 8})
    await ClockCycles(dut.clk, 300)
    bench.quiesce = True
    waited = 0
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        waited += 1
        if int(dut.axi_idle.value):
            break
        if waited > 5000:
            bench.fail("axi_idle never rose under quiesce")
            break
    dut._log.info("axi_idle after %d cycles of quiesce", waited)
    reads_before = len(bench.mem.ar_log)
    for _ in range(50):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.axi_idle.value):
            bench.fail("axi_idle fell while quiesced")
            break
    if len(bench.mem.ar_log) != reads_before:
        bench.fail("a burst was issued while quiesced and idle")
    dut._log.info("soft reset of the unit alone, memory keeps running")
    await bench.reset(cycles=4)
    bench.quiesce = False
    post_mixed(bench, rng, {"desc": 4, "slot": 4, "luma": 6, "wt": 3, "event": 4, "cand": 4})
    await bench.drain()
    bench.finish()


@cocotb.test()
async def reset_mid_burst(dut):
    """Reset with reads and writes in flight, then traffic from the first cycle after reset"""
    rng = random.Random(61)
    bench = await start(dut, seed=61)
    bench.mem.stall(r=0.3, b=0.3, w=0.3)
    for round_index in range(2):
        post_mixed(bench, rng, {"desc": 4, "slot": 4, "luma": 8, "wt": 4, "event": 6, "cand": 8})
        await ClockCycles(dut.clk, rng.randint(200, 500))
        dut._log.info("round %d: reset with %d reads outstanding", round_index, bench.outstanding)
        post_mixed(bench, rng, {"desc": 1, "slot": 1, "luma": 1, "wt": 1, "event": 1, "cand": 1})
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        bench.in_reset = True
        bench.forget_all()
        await ClockCycles(dut.clk, 5)
        post_mixed(bench, rng, {"desc": 1, "slot": 1, "luma": 1, "wt": 1, "event": 1, "cand": 1})
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.in_reset = False
        await bench.drain()
        accepted = {name: client.accepted for name, client in bench.readers.items()}
        dut._log.info("after reset: %s", accepted)
    bench.finish()


# Job clients carry the error port and the flush
assert JOB_CLIENTS == {"luma", "wt", "cand"}
