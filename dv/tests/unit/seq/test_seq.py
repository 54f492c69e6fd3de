"""Sequencer unit tests: issue stream, checks, teardown, halt and gap"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import seq_model as model
from seq_model import OP_BIN, OP_PLANE, OP_SCORE, entry

CFG_FIELDS = ["mode", "index", "k", "s", "pool", "cin", "cout", "gin", "gout", "groups",
              "chunks", "src", "dst", "in_w", "in_h", "in_pitch", "conv_w", "conv_h", "out_w",
              "out_h", "out_pitch", "ring_pitch", "wt_addr", "thr", "last"]
WT_BASE = 0x4000_0000
WATCHDOG = 20
JOB_CYCLES = 1000
LAYER_CYCLES = 100
# The harness already holds the threshold release 8 cycles behind the weights, so 42 more
# puts it 50 behind
THR_LAG = 42
# Cycles that post-processing stays busy after a layer's last issue, well past the harness's
# own drain latency and credit delay
BANK_HOLD = 60


class Bench:
    """Drives the testbench ports and records what the sequencer does, cycle by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.issues = []
        self.layers = []
        self.events = []
        self.wloads = []
        self.tloads = []
        self.gaps = []
        self.layer_ends = []
        self.flush_cycles = 0
        self.restores = 0
        self.closes = 0
        self.job_starts = 0
        self.stalls = [0, 0, 0, 0]
        self.post_holds = []
        self.luma_violations = []
        self.releases = []
        self.table = {}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        defaults = dict(
            rst_n=0, opc_we=0, opc_waddr=0, opc_wdata=0, job_valid=0, job_index=0,
            job_read_err=0, job_resp=0, job_fault=0, job_width=8, job_height=8,
            job_table_start=0, job_frame_start=1, job_scale=0, job_cand_base=0, evt_ready=1,
            evt_space=1, enable=1, abort=0, quiesce=0, wt_base=WT_BASE, frame_open=0,
            spad_delay=2, luma_rows=0xFFFF, credit_delay=6, credit_hold=0, load_delay=4,
            thr_delay=3, post_hold=0, thr_release_lag=0, cand_count=0, cand_trunc=0, err_valid=0,
            err_client=0, err_resp=0)
        for name, value in defaults.items():
            getattr(dut, name).value = value
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 2)

    async def write_table(self, base, entries):
        dut = self.dut
        for offset, fields in enumerate(entries):
            index = (base + offset) % 64
            self.table[index] = fields
            dut.opc_we.value = 1
            dut.opc_waddr.value = index
            dut.opc_wdata.value = model.pack(fields)
            await RisingEdge(dut.clk)
        dut.opc_we.value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.issue_valid.value):
                command = tuple(int(getattr(dut, "issue_" + name).value) for name in (
                    "group", "slot", "ox", "oy", "chunk", "first", "last", "group_last",
                    "layer_last"))
                self.issues.append((self.cycle, command, int(dut.luma_rows.value)))
            if int(dut.layer_start.value):
                cfg = {name: int(getattr(dut, "cfg_" + name).value) for name in CFG_FIELDS}
                self.layers.append((self.cycle, cfg))
            if int(dut.evt_valid.value) and int(dut.evt_ready.value):
                self.events.append((self.cycle, int(dut.evt_data.value)))
            if int(dut.wload_valid.value) and int(dut.wload_ready.value):
                self.wloads.append((self.cycle, int(dut.wload_slot.value),
                                    int(dut.wload_addr.value), int(dut.wload_rows.value)))
            if int(dut.tload_valid.value) and int(dut.tload_ready.value):
                self.tloads.append((self.cycle, int(dut.tload_slot.value),
                                    int(dut.tload_thr.value)))
            for kind, name in (("weight", "wload_released"), ("thr", "tload_released")):
                pulses = int(getattr(dut, name).value)
                for slot in range(2):
                    if (pulses >> slot) & 1:
                        self.releases.append((self.cycle, kind, slot))
            if int(dut.perf_gap_valid.value):
                self.gaps.append(int(dut.perf_gap.value))
            if int(dut.perf_layer_end.value):
                self.layer_ends.append((int(dut.perf_layer_index.value),
                                        int(dut.perf_layer_cycles.value)))
            self.flush_cycles += int(dut.flush.value)
            self.restores += int(dut.cand_restore.value)
            self.closes += int(dut.frame_close.value)
            self.job_starts += int(dut.job_start.value)
            self.post_holds.append(int(dut.post_hold.value))
            stall = int(dut.perf_stall.value)
            for cause in range(4):
                self.stalls[cause] += (stall >> cause) & 1

    async def post_job(self, index=0, width=8, height=8, table_start=0, frame_start=1,
                       read_err=0, resp=0, fault=0, wait=True, expected=JOB_CYCLES):
        dut = self.dut
        dut.job_index.value = index
        dut.job_width.value = width
        dut.job_height.value = height
        dut.job_table_start.value = table_start
        dut.job_frame_start.value = frame_start
        dut.job_read_err.value = read_err
        dut.job_resp.value = resp
        dut.job_fault.value = fault
        dut.job_valid.value = 1
        for _ in range(WATCHDOG * JOB_CYCLES):
            await ReadOnly()
            ready = int(dut.job_ready.value)
            await RisingEdge(dut.clk)
            if ready:
                break
        else:
            raise AssertionError(f"job {index} not accepted within {WATCHDOG * JOB_CYCLES} cycles")
        dut.job_valid.value = 0
        if frame_start and not read_err and not fault:
            dut.frame_open.value = 1
        if wait:
            return await self.wait_event(expected)
        return None

    async def wait_event(self, expected=JOB_CYCLES):
        count = len(self.events)
        for _ in range(WATCHDOG * expected):
            await RisingEdge(self.dut.clk)
            if len(self.events) > count:
                return self.events[count][1]
        raise AssertionError(f"no event within {WATCHDOG * expected} cycles "
                             f"({WATCHDOG} times the expected {expected})")

    async def wait_until(self, condition, what, expected=JOB_CYCLES):
        """Wait for a condition, checked after each clock edge, within the cycle budget."""
        for _ in range(WATCHDOG * expected):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{what} not seen within {WATCHDOG * expected} cycles "
                             f"({WATCHDOG} times the expected {expected})")

    async def idle(self, cycles=5):
        await ClockCycles(self.dut.clk, cycles)


def check_layers(bench, expected, first=0):
    seen = [cfg for _, cfg in bench.layers[first:]]
    bench.dut._log.info("layer starts at %s", [cycle for cycle, _ in bench.layers])
    assert len(seen) == len(expected), f"{len(seen)} layer starts, expected {len(expected)}"
    for position, (got, want) in enumerate(zip(seen, expected)):
        for name in CFG_FIELDS:
            assert got[name] == want[name], \
                f"layer {position} field {name}: got {got[name]}, expected {want[name]}"


def check_stream(bench, layers, first=0):
    commands = [command for _, command, _ in bench.issues[first:]]
    expected = model.issue_stream(layers)
    assert len(commands) == len(expected), \
        f"{len(commands)} issues, expected {len(expected)}"
    for position, (got, want) in enumerate(zip(commands, expected)):
        assert got == want, f"issue {position}: got {got}, expected {want}"


def check_loads(bench, layers, first=0):
    expected = model.group_loads(layers)
    weights = [(addr, rows) for _, _, addr, rows in bench.wloads[first:]]
    thresholds = [thr for _, _, thr in bench.tloads[first:]]
    assert weights == [(addr, rows) for addr, rows, _ in expected], "weight loads differ"
    assert thresholds == [thr for _, _, thr in expected], "threshold loads differ"
    slots = [slot for _, slot, _, _ in bench.wloads[first:]]
    assert slots == [n % 2 for n in range(len(slots))], "load slots do not alternate"


def check_slot_reuse(bench):
    """No load targets a slot before both releases of the group that last held it."""
    loads = sorted([(cycle, "weight", slot) for cycle, slot, _, _ in bench.wloads] +
                   [(cycle, "thr", slot) for cycle, slot, _ in bench.tloads])
    held = {("weight", 0): 0, ("weight", 1): 0, ("thr", 0): 0, ("thr", 1): 0}
    waits = []
    for cycle, kind, slot in loads:
        owed = held[(kind, slot)]
        latest = None
        for release in ("weight", "thr"):
            seen = [when for when, what, where in bench.releases
                    if what == release and where == slot and when <= cycle]
            assert len(seen) >= owed, (
                f"{kind} load into slot {slot} at cycle {cycle} before the {release} release "
                f"of its previous group ({len(seen)} of {owed} seen)")
            if owed:
                latest = max(latest or 0, seen[owed - 1])
        if owed:
            waits.append(cycle - latest)
        held[(kind, slot)] += 1
    return waits


async def run_network(dut, entries, width, height, start=0, index=3):
    bench = Bench(dut)
    await bench.start()
    await bench.write_table(start, entries)
    layers, rejection = model.decode(bench.table, start, width, height, WT_BASE)
    assert rejection is None
    dut._log.info("running %d layers, %d issues expected", len(layers),
                  len(model.issue_stream(layers)))
    expected = len(model.issue_stream(layers)) + LAYER_CYCLES * len(layers)
    data = await bench.post_job(index=index, width=width, height=height, table_start=start,
                                expected=expected)
    assert data == model.evt_done(index, 0, 0), f"event {data:#x}"
    check_layers(bench, layers)
    check_stream(bench, layers)
    check_loads(bench, layers)
    dut._log.info("stream of %d issues matches", len(bench.issues))
    return bench, layers


@cocotb.test()
async def binary_stream(dut):
    """Two binary layers with pooling and stride 2 against the loop nest."""
    entries = [
        entry(OP_BIN, k=3, s=1, cin=32, cout=64, src=0, dst=1, wt=0x10, thr=0),
        entry(OP_BIN, k=3, s=2, pool=2, cin=64, cout=32, src=1, dst=0, wt=0x40, thr=64),
        entry(OP_BIN, k=1, s=1, cin=32, cout=32, src=0, dst=1, wt=0x80, thr=96, last=1),
    ]
    bench, _ = await run_network(dut, entries, width=7, height=5)
    cand = bench.layer_ends
    assert [index for index, _ in cand] == [0, 1, 2], "layer end indices"


@cocotb.test()
async def plane_stream(dut):
    """Plane-mode first layer, then a binary layer and a SCORE layer."""
    entries = [
        entry(OP_PLANE, k=5, s=2, pool=2, cout=32, dst=0, wt=0, thr=0),
        entry(OP_BIN, k=3, s=1, cin=32, cout=64, src=0, dst=1, wt=0x20, thr=32),
        entry(OP_SCORE, k=1, s=1, cin=64, cout=5, src=1, dst=0, wt=0x60, thr=96, cand=1, last=1),
    ]
    await run_network(dut, entries, width=37, height=11, start=5)


@cocotb.test()
async def score_stream(dut):
    """SCORE with a 3x3 kernel as the only layer of a job."""
    entries = [entry(OP_SCORE, k=3, s=1, cin=64, cout=16, src=1, dst=0, wt=3, thr=2000,
                     last=1)]
    bench, _ = await run_network(dut, entries, width=6, height=4, start=62)
    assert bench.flush_cycles == 0


@cocotb.test()
async def no_bubbles(dut):
    """With weights loaded in time, a layer issues on every cycle across groups and rows."""
    entries = [entry(OP_BIN, k=3, s=1, cin=32, cout=64, src=0, dst=1, thr=0, last=1)]
    bench = Bench(dut)
    await bench.start()
    dut.credit_delay.value = 2
    dut.load_delay.value = 2
    dut.thr_delay.value = 2
    await bench.write_table(0, entries)
    await bench.post_job(width=9, height=6)
    cycles = [cycle for cycle, _, _ in bench.issues]
    holes = [b - a for a, b in zip(cycles, cycles[1:]) if b - a != 1]
    dut._log.info("%d issues over %d cycles", len(cycles), cycles[-1] - cycles[0] + 1)
    assert not holes, f"bubbles in the issue stream: {holes}"


@cocotb.test()
async def luma_gate(dut):
    """A plane-mode tile issues only once its luma rows are in the ring."""
    entries = [entry(OP_PLANE, k=5, s=1, cout=64, dst=1, last=1)]
    bench = Bench(dut)
    await bench.start()
    await bench.write_table(0, entries)
    dut.luma_rows.value = 0
    layers, _ = model.decode(bench.table, 0, 17, 9, WT_BASE)
    cocotb.start_soon(bench.post_job(width=17, height=9, wait=False))
    rows = 0
    expected_rows = layers[0]["groups"] * layers[0]["in_h"]
    while not bench.events:
        assert rows < WATCHDOG * expected_rows, f"no event after {rows} luma rows"
        await ClockCycles(dut.clk, 40)
        rows += 1
        dut.luma_rows.value = rows
    layer = layers[0]
    for cycle, command, present in bench.issues:
        if command[4] == 0:
            need = model.luma_need(layer, command[0], command[3])
            assert present >= need, f"tile {command} at cycle {cycle} with {present} rows"
    check_stream(bench, layers)
    assert bench.stalls[1] > 0, "no input stall counted"
    dut._log.info("%d tiles waited for luma rows correctly", len(bench.issues) // 8)


@cocotb.test()
async def credit_limit(dut):
    """Issue stops at POST_CREDITS pixels while post holds its credits."""
    entries = [entry(OP_BIN, k=1, s=1, cin=32, cout=32, src=0, dst=1, last=1)]
    bench = Bench(dut)
    await bench.start()
    await bench.write_table(0, entries)
    dut.credit_hold.value = 1
    cocotb.start_soon(bench.post_job(width=16, height=8, wait=False))
    await ClockCycles(dut.clk, 300)
    pixels = sum(command[5] for _, command, _ in bench.issues)
    assert pixels == 32, f"{pixels} pixels issued without credits back"
    assert bench.stalls[2] > 200, "credit stall not counted"
    dut.credit_hold.value = 0
    data = await bench.wait_event()
    assert data == model.evt_done(0, 0, 0)
    layers, _ = model.decode(bench.table, 0, 16, 8, WT_BASE)
    check_stream(bench, layers)


@cocotb.test()
async def bank_stall_counts_drain_wait(dut):
    """A decoded next layer that waits for its source bank is charged to the bank stall."""
    entries = [
        entry(OP_BIN, k=3, s=1, cin=32, cout=32, src=0, dst=1, wt=0x10, thr=0),
        entry(OP_BIN, k=1, s=1, cin=32, cout=32, src=1, dst=0, wt=0x80, thr=32, last=1),
    ]
    bench = Bench(dut)
    await bench.start()
    await bench.write_table(0, entries)
    layers, _ = model.decode(bench.table, 0, 8, 8, WT_BASE)
    cocotb.start_soon(bench.post_job(width=8, height=8, wait=False))

    # Hold post-processing busy from the first layer's start to past its last issue
    await bench.wait_until(lambda: len(bench.layers) == 1, "first layer start")
    dut.post_hold.value = 1
    await bench.wait_until(lambda: any(command[8] for _, command, _ in bench.issues),
                           "last issue of the first layer")
    await ClockCycles(dut.clk, BANK_HOLD)
    dut.post_hold.value = 0
    data = await bench.wait_event()
    assert data == model.evt_done(0, 0, 0), f"event {data:#x}"
    check_stream(bench, layers)

    # Check that the second layer was decoded before the drain began
    last_issue = next(cycle for cycle, command, _ in bench.issues if command[8])
    second_load = model.group_loads(layers)[layers[0]["groups"]][0]
    load_cycle = next(cycle for cycle, _, addr, _ in bench.wloads if addr == second_load)
    assert load_cycle < last_issue, \
        f"second layer loaded at cycle {load_cycle}, after the last issue at {last_issue}"

    # Expect one stall cycle from the cycle after the last issue to the bank release
    release = next(cycle for cycle, hold in enumerate(bench.post_holds, 1)
                   if cycle > last_issue and not hold)
    expected = release - last_issue
    dut._log.info("last issue at cycle %d, bank released at %d, bank stall %d cycles",
                  last_issue, release, bench.stalls[3])
    assert bench.stalls[3] == expected, \
        f"bank stall {bench.stalls[3]} cycles, expected {expected}"


@cocotb.test()
async def error_after_abort_is_discarded(dut):
    """An error reported in the first cycle of an abort teardown leaves the job aborted."""
    bench = Bench(dut)
    await bench.start()
    await start_abortable(dut, bench, 11)
    await ClockCycles(dut.clk, 60)

    # Abort, then raise a weight read error in the first teardown cycle
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    dut.err_client.value = model.CL_WEIGHT
    dut.err_resp.value = 2
    dut.err_valid.value = 1
    await ReadOnly()
    assert int(dut.flush.value) == 1, "error not inside the teardown"
    await RisingEdge(dut.clk)
    dut.err_valid.value = 0

    data = await bench.wait_event()
    assert data == model.evt_aborted(11), f"event {data:#x}"
    await bench.idle(5)
    assert int(dut.halted.value) == 0, "halted after an aborted job"
    await run_clean_job(dut, bench, 12)
    dut._log.info("error during the abort teardown discarded, next job done")


async def expect_rejection(dut, bench, entries, width, height, index, start=0):
    await bench.write_table(start, entries)
    layers, rejection = model.decode(bench.table, start, width, height, WT_BASE)
    assert rejection is not None, "model accepts the network"
    issues = len(bench.issues)
    layer_count = len(bench.layers)
    data = await bench.post_job(index=index, width=width, height=height, table_start=start)
    assert data == model.evt_rejected(index, *rejection), \
        f"event {data:#x}, expected rejection {rejection}"
    check_layers(bench, layers, first=layer_count)
    check_stream(bench, layers, first=issues)
    return rejection


@cocotb.test()
async def rejections(dut):
    """Every reject reason, on the first layer and on a later one."""
    bench = Bench(dut)
    await bench.start()
    good = entry(OP_BIN, k=3, s=1, cin=32, cout=32, src=0, dst=1)
    cases = [
        ("opcode", entry(7)),
        ("kernel", entry(OP_BIN, k=7, src=0, dst=1)),
        ("kernel", entry(OP_SCORE, k=5, cout=4, src=0, dst=1, last=1)),
        ("stride", entry(OP_BIN, k=3, s=3, src=0, dst=1)),
        ("stride", entry(OP_SCORE, k=1, s=2, cout=4, src=0, dst=1, last=1)),
        ("pool", entry(OP_BIN, k=3, pool=1, src=0, dst=1)),
        ("pool", entry(OP_SCORE, k=1, pool=2, cout=4, src=0, dst=1, last=1)),
        ("cin", entry(OP_BIN, k=3, cin=48, src=0, dst=1)),
        ("cin", entry(OP_BIN, k=3, cin=288, src=0, dst=1)),
        ("cout", entry(OP_BIN, k=3, cout=0, src=0, dst=1)),
        ("cout", entry(OP_SCORE, k=1, cout=17, src=0, dst=1, last=1)),
        ("window", entry(OP_BIN, k=5, cin=96, src=0, dst=1)),
        ("plane_not_first", entry(OP_PLANE, k=3, dst=0)),
        ("score_not_last", entry(OP_SCORE, k=1, cout=4, src=0, dst=1)),
        ("src_eq_dst", entry(OP_BIN, k=3, src=1, dst=1)),
        ("src_chain", entry(OP_BIN, k=3, src=0, dst=1)),
        ("cin_chain", entry(OP_BIN, k=3, cin=64, src=1, dst=0)),
        ("thr_range", entry(OP_BIN, k=3, cin=32, cout=64, src=1, dst=0, thr=1985)),
        ("empty_map", entry(OP_BIN, k=3, s=2, pool=2, src=1, dst=0)),
    ]
    for number, (reason, bad) in enumerate(cases):
        for position in (0, 1):
            if position == 0 and reason in ("plane_not_first", "src_chain", "cin_chain"):
                continue
            entries = ([bad] if position == 0 else [good, bad]) + [
                entry(OP_BIN, k=1, cin=32, src=1, dst=0, last=1)]
            height = 1 if reason == "empty_map" else 3
            rejection = await expect_rejection(dut, bench, entries, 3, height,
                                               index=number, start=10)
            assert rejection == (10 + position, model.REJECT[reason]), \
                f"case {reason}: model gives {rejection}"
            dut._log.info("rejected %s at position %d", reason, position)
    # Entry 63 without last
    entries = [good, entry(OP_BIN, k=3, cin=32, src=1, dst=0)]
    rejection = await expect_rejection(dut, bench, entries, 3, 3, index=40, start=62)
    assert rejection == (63, model.REJECT["no_last"])
    assert bench.restores == len(bench.events), "cand_restore not pulsed per rejection"


@cocotb.test()
async def bank_fit_looks_two_ahead(dut):
    """A 160x101x64 map fits with a 1x1 reader and is rejected with a 3x3 reader."""
    bench = Bench(dut)
    await bench.start()
    first = entry(OP_BIN, k=3, s=1, cin=32, cout=64, src=0, dst=1, wt=0)
    rejection = await expect_rejection(
        dut, bench, [first, entry(OP_BIN, k=3, cin=64, cout=32, src=1, dst=0, last=1)],
        160, 101, index=1)
    assert rejection == (0, model.REJECT["bank_fit"])
    assert not bench.layers, "rejected layer started"
    await bench.write_table(0, [first, entry(OP_BIN, k=1, cin=64, cout=32, src=1, dst=0,
                                             last=1)])
    await bench.post_job(index=2, width=160, height=101, wait=False)
    await bench.wait_until(lambda: bench.layers, "first layer start")
    cfg = bench.layers[0][1]
    assert cfg["out_pitch"] == 322, f"pitch {cfg['out_pitch']}"
    assert cfg["out_h"] * cfg["out_pitch"] == 32522
    await ClockCycles(dut.clk, 50)
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    data = await bench.wait_event()
    assert data == model.evt_aborted(2)


@cocotb.test()
async def next_layer_prefetch(dut):
    """The next layer's first group is loaded while the last group still issues."""
    entries = [
        entry(OP_BIN, k=3, s=1, cin=32, cout=64, src=0, dst=1, wt=0x100, thr=0),
        entry(OP_BIN, k=3, s=1, cin=64, cout=32, src=1, dst=0, wt=0x900, thr=64, last=1),
    ]
    bench, layers = await run_network(dut, entries, width=12, height=8)
    next_addr = layers[1]["wt_addr"]
    load_cycle = next(cycle for cycle, _, addr, _ in bench.wloads if addr == next_addr)
    last_cycle = next(cycle for cycle, command, _ in bench.issues if command[8])
    last_group_start = next(cycle for cycle, command, _ in bench.issues
                            if command[0] == layers[0]["groups"] - 1)
    dut._log.info("next layer load at %d, last group %d..%d", load_cycle, last_group_start,
                  last_cycle)
    assert last_group_start <= load_cycle < last_cycle, "next layer's group 0 not prefetched"


@cocotb.test()
async def layer_gap(dut):
    """Gap from the last issue of a layer to the first of the next, instant responders."""
    entries = [
        entry(OP_BIN, k=3, s=1, cin=32, cout=32, src=0, dst=1, wt=0, thr=0),
        entry(OP_BIN, k=3, s=1, cin=32, cout=32, src=1, dst=0, wt=0x80, thr=32),
        entry(OP_BIN, k=1, s=1, cin=32, cout=32, src=0, dst=1, wt=0x100, thr=64, last=1),
    ]
    bench = Bench(dut)
    await bench.start()
    dut.spad_delay.value = 0
    dut.credit_delay.value = 0
    dut.load_delay.value = 0
    dut.thr_delay.value = 0
    await bench.write_table(0, entries)
    layers, _ = model.decode(bench.table, 0, 10, 10, WT_BASE)
    await bench.post_job(width=10, height=10,
                         expected=len(model.issue_stream(layers)) + LAYER_CYCLES * len(layers))
    lasts = [cycle for cycle, command, _ in bench.issues if command[8]]
    firsts = [bench.issues[0][0]] + [bench.issues[n + 1][0] for n, (_, command, _) in
                                     enumerate(bench.issues[:-1]) if command[8]]
    measured = [b - a for a, b in zip(lasts, firsts[1:])]
    dut._log.info("gaps measured %s, reported %s", measured, bench.gaps)
    assert bench.gaps == measured, "reported gaps differ from the issue stream"
    assert max(measured) <= 40, "layer gap over the planned 40 cycles"


async def start_abortable(dut, bench, index):
    entries = [
        entry(OP_BIN, k=3, s=1, cin=32, cout=64, src=0, dst=1, wt=0, thr=0),
        entry(OP_BIN, k=3, s=1, cin=64, cout=32, src=1, dst=0, wt=0x80, thr=64, last=1),
    ]
    await bench.write_table(0, entries)
    await bench.post_job(index=index, width=10, height=10, wait=False)


async def pulse(dut, name, cycles=1):
    getattr(dut, name).value = 1
    await ClockCycles(dut.clk, cycles)
    getattr(dut, name).value = 0


async def run_clean_job(dut, bench, index):
    """A one-layer job that must complete normally after an abnormal end."""
    await bench.write_table(20, [entry(OP_BIN, k=1, cin=32, cout=32, src=0, dst=1, last=1)])
    issues = len(bench.issues)
    data = await bench.post_job(index=index, width=4, height=4, table_start=20)
    assert data == model.evt_done(index, 0, 0), f"event {data:#x}"
    layers, _ = model.decode(bench.table, 20, 4, 4, WT_BASE)
    check_stream(bench, layers, first=issues)


@cocotb.test()
async def abort_points(dut):
    """Abort before the first issue, mid-layer, in the drain, and while idle."""
    bench = Bench(dut)
    await bench.start()
    for index, delay in enumerate((3, 12, 150, 400)):
        await start_abortable(dut, bench, 10 + index)
        await ClockCycles(dut.clk, delay)
        restores = bench.restores
        await pulse(dut, "abort")
        data = await bench.wait_event()
        assert data == model.evt_aborted(10 + index), f"abort at {delay}: event {data:#x}"
        assert bench.restores == restores + 1, "no cand_restore"
        assert int(dut.halted.value) == 0
        dut._log.info("abort after %d cycles: aborted event", delay)
        await run_clean_job(dut, bench, 30 + index)
    # Abort while idle does nothing
    events = len(bench.events)
    await pulse(dut, "abort")
    await bench.idle(20)
    assert len(bench.events) == events and int(dut.busy.value) == 0
    # Drain of the last layer: hold post busy, abort ends the job
    await bench.write_table(20, [entry(OP_BIN, k=1, cin=32, cout=32, src=0, dst=1, last=1)])
    dut.post_hold.value = 1
    await bench.post_job(index=50, width=4, height=4, table_start=20, wait=False)
    await bench.wait_until(lambda: any(command[8] for _, command, _ in bench.issues[-1:]),
                           "last issue of the layer")
    await ClockCycles(dut.clk, 30)
    assert len(bench.events) == events, "done before post was idle"
    await pulse(dut, "abort")
    dut.post_hold.value = 0
    data = await bench.wait_event()
    assert data == model.evt_aborted(50)


@cocotb.test()
async def abort_on_handover(dut):
    """Abort in the cycle in which a done event is handed over does nothing."""
    bench = Bench(dut)
    await bench.start()
    await bench.write_table(20, [entry(OP_BIN, k=1, cin=32, cout=32, src=0, dst=1, last=1)])
    dut.evt_ready.value = 0
    await bench.post_job(index=5, width=4, height=4, table_start=20, wait=False)
    await bench.wait_until(lambda: int(dut.evt_valid.value), "event offer")
    await ClockCycles(dut.clk, 3)
    dut.evt_ready.value = 1
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    dut.evt_ready.value = 1
    await bench.idle(20)
    assert [data for _, data in bench.events] == [model.evt_done(5, 0, 0)]
    assert int(dut.busy.value) == 0 and int(dut.halted.value) == 0


@cocotb.test()
async def error_teardown_and_halt(dut):
    """A weight read error ends the job once, absorbs aborts, and halts until abort."""
    bench = Bench(dut)
    await bench.start()
    await start_abortable(dut, bench, 7)
    await ClockCycles(dut.clk, 60)
    dut.post_hold.value = 1
    dut.err_client.value = model.CL_WEIGHT
    dut.err_resp.value = 2
    await pulse(dut, "err_valid")
    await ClockCycles(dut.clk, 3)
    assert int(dut.flush.value) == 1, "no flush after the error"
    await pulse(dut, "abort")
    await ClockCycles(dut.clk, 5)
    dut.post_hold.value = 0
    data = await bench.wait_event()
    assert data == model.evt_error(7, model.SRC_WEIGHT_READ, 2), f"event {data:#x}"
    await bench.idle(5)
    assert int(dut.halted.value) == 1, "not halted after the error"
    # Halted: a posted job waits
    cocotb.start_soon(bench.post_job(index=8, width=4, height=4, table_start=20, wait=False))
    await bench.write_table(20, [entry(OP_BIN, k=1, cin=32, cout=32, src=0, dst=1, last=1)])
    await bench.idle(30)
    assert bench.job_starts == 1, "job accepted while halted"
    await pulse(dut, "abort")
    data = await bench.wait_event()
    assert data == model.evt_done(8, 0, 0)
    assert len(bench.events) == 2
    dut._log.info("error event once, halt cleared by abort, next job done")


@cocotb.test()
async def abort_on_error_handover(dut):
    """Abort in the handover cycle of an error event is absorbed and the halt stays."""
    bench = Bench(dut)
    await bench.start()
    dut.evt_ready.value = 0
    await start_abortable(dut, bench, 9)
    await ClockCycles(dut.clk, 40)
    dut.err_client.value = model.CL_CAND
    dut.err_resp.value = 3
    await pulse(dut, "err_valid")
    await bench.wait_until(lambda: int(dut.evt_valid.value), "event offer")
    dut.evt_ready.value = 1
    await pulse(dut, "abort")
    await bench.idle(5)
    assert bench.events[-1][1] == model.evt_error(9, model.SRC_CAND_WRITE, 3)
    assert int(dut.halted.value) == 1, "abort in the handover cycle cleared the halt"
    await pulse(dut, "abort")
    await bench.idle(2)
    assert int(dut.halted.value) == 0


@cocotb.test()
async def descriptor_errors(dut):
    """Descriptor read error, bad descriptor and a job on a closed frame."""
    bench = Bench(dut)
    await bench.start()
    await bench.write_table(20, [entry(OP_BIN, k=1, cin=32, cout=32, src=0, dst=1, last=1)])
    data = await bench.post_job(index=1, frame_start=0, table_start=20)
    assert data == model.evt_error(1, model.SRC_FRAME_CLOSED), f"event {data:#x}"
    assert bench.job_starts == 0 and bench.closes == 0
    data = await bench.post_job(index=2, fault=3, table_start=20)
    assert data == model.evt_error(2, model.SRC_DESC_CHECK, fault=3), f"event {data:#x}"
    assert bench.closes == 1 and int(dut.halted.value) == 0
    data = await bench.post_job(index=3, fault=1, frame_start=0, table_start=20)
    assert data == model.evt_error(3, model.SRC_DESC_CHECK, fault=1)
    assert bench.closes == 1, "frame closed by a fault without frame start"
    data = await bench.post_job(index=4, read_err=1, resp=3, table_start=20)
    assert data == model.evt_error(4, model.SRC_DESC_READ, 3), f"event {data:#x}"
    await bench.idle(2)
    assert bench.closes == 2 and int(dut.halted.value) == 1
    assert bench.job_starts == 0 and not bench.issues
    await pulse(dut, "abort")
    await bench.idle(2)
    assert int(dut.halted.value) == 0


@cocotb.test()
async def accept_conditions(dut):
    """No job is taken while disabled, without event space, or during quiesce."""
    bench = Bench(dut)
    await bench.start()
    await bench.write_table(20, [entry(OP_BIN, k=1, cin=32, cout=32, src=0, dst=1, last=1)])
    for name, value in (("enable", 0), ("evt_space", 0), ("quiesce", 1)):
        getattr(dut, name).value = value
        cocotb.start_soon(bench.post_job(index=6, width=4, height=4, table_start=20,
                                         wait=False))
        await bench.idle(30)
        assert bench.job_starts == 0, f"job taken with {name}={value}"
        getattr(dut, name).value = 1 - value
        await bench.wait_event()
        await bench.idle(3)
        bench.job_starts = 0
        dut._log.info("job waited for %s", name)


@cocotb.test()
async def quiesce_aborts(dut):
    """Quiesce ends a running job with an aborted event and holds off the next one."""
    bench = Bench(dut)
    await bench.start()
    await start_abortable(dut, bench, 12)
    await ClockCycles(dut.clk, 80)
    dut.quiesce.value = 1
    data = await bench.wait_event()
    assert data == model.evt_aborted(12), f"event {data:#x}"
    cocotb.start_soon(bench.post_job(index=13, width=4, height=4, table_start=0, wait=False))
    await bench.idle(30)
    assert bench.job_starts == 1 and int(dut.busy.value) == 0
    dut.quiesce.value = 0
    await bench.wait_event()
    dut._log.info("quiesce aborted the job and held the next one")


@cocotb.test()
async def slot_waits_for_both_releases(dut):
    """With post releasing thresholds 50 cycles after the weights, no slot is reloaded early."""
    entries = [
        entry(OP_BIN, k=1, s=1, cin=32, cout=128, src=0, dst=1, wt=0x200, thr=0),
        entry(OP_BIN, k=1, s=1, cin=128, cout=64, src=1, dst=0, wt=0x400, thr=128, last=1),
    ]
    bench = Bench(dut)
    await bench.start()
    dut.thr_release_lag.value = THR_LAG
    await bench.write_table(0, entries)
    layers, rejection = model.decode(bench.table, 0, 4, 4, WT_BASE)
    assert rejection is None
    groups = sum(layer["groups"] for layer in layers)
    assert layers[0]["groups"] >= 4

    # Allow every group to wait out the late release, and check the loads even if the job hangs
    expected = len(model.issue_stream(layers)) + LAYER_CYCLES * len(layers) + groups * THR_LAG
    try:
        data = await bench.post_job(index=4, width=4, height=4, expected=expected)
    finally:
        waits = check_slot_reuse(bench)
    assert data == model.evt_done(4, 0, 0), f"event {data:#x}"
    check_layers(bench, layers)
    check_stream(bench, layers)
    check_loads(bench, layers)

    # Check the threshold releases really trail the weight releases
    weight = [cycle for cycle, kind, _ in bench.releases if kind == "weight"]
    thr = [cycle for cycle, kind, _ in bench.releases if kind == "thr"]
    assert len(weight) == len(thr) == groups, f"{len(weight)} and {len(thr)} releases, {groups} groups"
    spread = [b - a for a, b in zip(weight, thr)]
    assert min(spread) >= 50, f"threshold releases only {min(spread)} cycles after the weights"

    # Check every slot was reloaded, each time after both releases
    assert len(waits) == 2 * (groups - 2), f"{len(waits)} slot reloads"
    dut._log.info("%d groups, %d slot reloads, each %d to %d cycles after the later release",
                  groups, len(waits), min(waits), max(waits))
