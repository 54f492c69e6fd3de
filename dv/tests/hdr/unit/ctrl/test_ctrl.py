"""Frame control unit tests: slot sequence, credits, completion, teardown and counters"""

import heapq
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly

# Figures from the specification and the block package
OUT_BEATS = 64
PIPE_DRAIN = 64
FRAME_GAP = 32
STREAMS = ("e0", "e1", "e2", "ref")
STREAM_E2 = 2
STREAM_REF = 3
STREAM_OUT = 4
STREAM_STATS = 5
SLVERR = 2
DECERR = 3
PIXEL_MASK = 0xFFF
WATCHDOG = 100_000
MAX_WIDTH = int(os.environ.get("SQB_HDR_MAX_WIDTH", "2048"))

# Queue entry layout, first field in the most significant bits
FRAME_FIELDS = (("width", 13), ("height", 13), ("cfa", 2), ("exposures", 2), ("ref_enable", 1),
                ("bank", 1), ("frame_id", 16), ("base", 160), ("stride", 160), ("stats_base", 32),
                ("ratio", 32), ("globals", 80))
COUNTERS = ("perf_cycles", "perf_wait_e0", "perf_wait_e1", "perf_wait_e2", "perf_wait_ref",
            "perf_wait_out")


def pack_frame(frame):
    value = 0
    for name, width in FRAME_FIELDS:
        value = (value << width) | (frame[name] & ((1 << width) - 1))
    return value


def used_streams(frame):
    return (True, frame["exposures"] >= 2, frame["exposures"] == 3, bool(frame["ref_enable"]))


def slot_list(frame):
    """Every slot of a frame in issue order: (x, y, flush)"""
    width = frame["width"]
    height = frame["height"]
    return [(x, y, x >= width or y >= height) for y in range(height + 2) for x in range(width + 2)]


def takes_credit(x, y):
    """A slot that starts an output beat: output pixel (x - 2, y - 2) with x - 2 a multiple of 8"""
    return x >= 2 and y >= 2 and (x - 2) % 8 == 0


class Run:
    """Expected and seen state of one frame"""

    def __init__(self, frame, start):
        self.frame = frame
        self.start = start
        self.slots = slot_list(frame)
        self.used = used_streams(frame)
        self.issued = 0
        self.beats = 0
        self.taken = [0, 0, 0, 0]
        self.stop_cycle = None
        self.end = None
        self.pulses = set()
        self.waits = [0, 0, 0, 0]
        self.wait_out = 0
        self.error = None
        self.aborted = False
        self.done_scheduled = False
        self.wr_done_cycle = None
        self.first_slot = None
        self.last_slot = None

    def next_slot(self):
        return self.slots[self.issued] if self.issued < len(self.slots) else None


class Bench:
    """Acts as the host port and both DMA sides and checks frame control cycle by cycle"""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.queue = []
        self.run = None
        self.runs = []
        self.tick = Event()
        self.requests = {}
        self.driven = {}
        # Stream and credit behaviour, changed by the tests
        self.gap = [0.3, 0.3, 0.3, 0.3]
        self.stream_hold = [False, False, False, False]
        self.credit_delay = (4, 40)
        self.credit_hold = None
        self.done_delay = (3, 12)
        self.idle_delay = (0, 40)
        self.enable = 1
        self.abort_with_done = False
        self.idle_lag = None
        self.reset_cycles = 0
        # Model state of this cycle
        self.state = "idle"
        self.halted = 0
        self.aborting = 0
        self.expect_end = (0, set())
        self.expect_issue = 0
        self.issue_detail = "no slot"
        self.last_issue = -PIPE_DRAIN
        self.take_cycle = None
        self.taken_frame = None
        self.previous = None
        # DMA model state
        self.returns = []
        self.returned = 0
        self.credit_now = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.rd_idle = 1
        self.wr_idle = 1
        self.rd_idle_at = None
        self.wr_idle_at = None
        self.done_at = None
        self.valid_now = [0, 0, 0, 0]
        self.gaps = []
        self.stalls_seen = 0

    # Set-up and helpers for the tests

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("queue_valid", "abort", "resume", "px_valid", "px_e0_data", "px_e1_data",
                     "px_e2_data", "px_ref_data", "rd_error", "rd_error_stream", "rd_error_resp",
                     "wr_credit", "wr_done", "wr_error", "wr_error_stream", "wr_error_resp",
                     "queue_frame"):
            getattr(dut, name).value = 0
        dut.enable.value = self.enable
        dut.rd_idle.value = 1
        dut.wr_idle.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())
        await self.cycles(2)

    async def cycles(self, count):
        for _ in range(count):
            await self.tick.wait()

    async def until(self, condition, what, limit=WATCHDOG):
        for _ in range(limit):
            if condition():
                return
            await self.tick.wait()
        raise AssertionError(f"{what} not seen within {limit} cycles")

    def request(self, **signals):
        """Drive these signals for one cycle from the next falling edge"""
        self.requests.update(signals)

    def frame(self, width, height, exposures=3, ref_enable=1, frame_id=None):
        frame = {name: self.rng.getrandbits(bits) for name, bits in FRAME_FIELDS}
        frame.update(width=width, height=height, exposures=exposures, ref_enable=ref_enable)
        if frame_id is not None:
            frame["frame_id"] = frame_id
        return frame

    def push(self, frame):
        self.queue.append(frame)

    async def finish(self, count, limit=WATCHDOG):
        """Wait until count frames have ended"""
        await self.until(lambda: sum(run.end is not None for run in self.runs) >= count,
                         f"end of frame {count}", limit)

    async def settle(self):
        """Wait until no frame runs and no request is pending"""
        await self.until(lambda: self.state == "idle" and not self.expect_end[1] and
                         not self.aborting, "idle state")

    # Cycle loop

    async def loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if self.reset_cycles:
                self.drive_reset()
                await ReadOnly()
                self.observe_reset()
            else:
                self.drive()
                await ReadOnly()
                self.observe()
            tick, self.tick = self.tick, Event()
            tick.set()

    def drive_reset(self):
        """Hold reset with the DMA sides and requests quiet, as the whole block resets together"""
        dut = self.dut
        self.reset_first = int(dut.rst_n.value) == 1
        self.reset_cycles -= 1
        dut.rst_n.value = 0 if self.reset_cycles else 1
        for name in ("queue_valid", "abort", "resume", "px_valid", "rd_error", "wr_error",
                     "wr_credit", "wr_done"):
            getattr(dut, name).value = 0
        dut.rd_idle.value = 1
        dut.wr_idle.value = 1
        self.requests = {}

    def observe_reset(self):
        """Every state machine idle and no pulse while reset is held and after it"""
        cycle = self.cycle
        for name in () if self.reset_first else ("slot_valid", "busy", "halted", "aborting", "done", "error", "abort_done",
                     "cfg_start", "rd_start", "wr_start", "rd_stop", "wr_stop", "px_take"):
            assert self.read(name) == 0, f"cycle {cycle}: {name} set in reset"
        if self.run is not None and self.run.end is None:
            self.run.end = cycle
            self.run.pulses = {"reset"}
        self.run = None
        self.state = "idle"
        self.state_next = "idle"
        self.halted = 0
        self.aborting = 0
        self.expect_end = (0, set())
        self.expect_issue = 0
        self.take_cycle = None
        self.rd_idle = 1
        self.wr_idle = 1
        self.rd_idle_at = None
        self.wr_idle_at = None
        self.done_at = None
        self.returns = []
        self.outstanding = 0
        self.last_issue = cycle - PIPE_DRAIN
        self.driven = {"rd_idle": 1, "wr_idle": 1, "wr_done": 0}

    def drive(self):
        dut = self.dut
        run = self.run
        requests, self.requests = self.requests, {}

        # Queue head
        dut.queue_valid.value = 1 if self.queue else 0
        dut.queue_frame.value = pack_frame(self.queue[0]) if self.queue else 0
        dut.enable.value = self.enable

        # Pixel streams with random gaps, values from a counter per stream
        valid = [0, 0, 0, 0]
        for lane in range(4):
            if self.state != "run" or not run.used[lane] or self.stream_hold[lane]:
                continue
            if run.taken[lane] < run.frame["width"] * run.frame["height"]:
                valid[lane] = int(self.rng.random() >= self.gap[lane])
        self.valid_now = valid
        dut.px_valid.value = sum(bit << lane for lane, bit in enumerate(valid))
        for lane, name in enumerate(STREAMS):
            value = self.pixel(run, lane, run.taken[lane]) if valid[lane] else 0
            getattr(dut, f"px_{name}_data").value = value

        # Credit returns, one a cycle
        self.credit_now = 0
        held = self.credit_hold is not None and self.credit_hold(self)
        if held and self.returns:
            self.stalls_seen += 1
        if self.returns and self.returns[0] <= self.cycle and not held:
            heapq.heappop(self.returns)
            self.credit_now = 1
            self.returned += 1
            self.outstanding -= 1
        dut.wr_credit.value = self.credit_now

        # Completion after the last slot and every beat, which leaves both sides idle
        wr_done = 0
        if self.done_at is not None and self.cycle >= self.done_at:
            wr_done = 1
            self.done_at = None
            if self.idle_lag:
                self.rd_idle_at = self.cycle + self.idle_lag[0]
                self.wr_idle_at = self.cycle + self.idle_lag[1]
            else:
                self.wr_idle = 1
                self.rd_idle = 1
            if self.abort_with_done:
                requests["abort"] = 1
                self.abort_with_done = False
        if self.rd_idle_at is not None and self.cycle >= self.rd_idle_at:
            self.rd_idle = 1
            self.rd_idle_at = None
        if self.wr_idle_at is not None and self.cycle >= self.wr_idle_at:
            self.wr_idle = 1
            self.wr_idle_at = None
        dut.wr_done.value = wr_done
        dut.rd_idle.value = self.rd_idle
        dut.wr_idle.value = self.wr_idle

        # One-cycle requests from the tests
        for name in ("abort", "resume", "rd_error", "rd_error_stream", "rd_error_resp", "wr_error",
                     "wr_error_stream", "wr_error_resp"):
            getattr(dut, name).value = requests.get(name, 0)
        self.driven = dict(requests, wr_done=wr_done, rd_idle=self.rd_idle, wr_idle=self.wr_idle)

    def pixel(self, run, lane, index):
        return (run.frame["frame_id"] * 97 + lane * 1024 + index) & PIXEL_MASK

    def read(self, name):
        return int(getattr(self.dut, name).value)

    def observe(self):
        cycle = self.cycle
        seen = {name: self.read(name) for name in (
            "queue_ready", "busy", "halted", "aborting", "run_valid", "done", "error",
            "abort_done", "cfg_start", "cfg_active", "px_take", "slot_valid", "rd_start", "rd_stop",
            "wr_start", "wr_stop", *COUNTERS)}

        # Issue as the rule allows, one slot a cycle
        assert seen["slot_valid"] == self.expect_issue, (
            f"cycle {cycle}: slot valid {seen['slot_valid']}, expected {self.expect_issue} "
            f"({self.issue_detail})")
        if seen["slot_valid"]:
            self.check_slot(cycle)

        # Frame ends and state flags
        self.check_state(seen, cycle)

        # Frame start
        if seen["cfg_start"] or self.take_cycle == cycle - 1:
            self.start_frame(seen, cycle)
        else:
            assert not seen["rd_start"] and not seen["wr_start"], f"cycle {cycle}: stray start"
        run = self.run

        # Counters: zero from reset, live while a frame runs, held after its end
        want = [0] * len(COUNTERS)
        if run is not None:
            end = run.end if run.end is not None else cycle
            want = [end - run.start, *run.waits, run.wait_out]
        got = [seen[name] for name in COUNTERS]
        assert got == want, f"cycle {cycle}: counters {got}, expected {want}"

        # DMA sides: busy from their start, idle again after a stop
        if seen["rd_start"]:
            self.rd_idle = 0
        if seen["wr_start"]:
            self.wr_idle = 0
        if seen["rd_stop"] and self.rd_idle_at is None and not self.rd_idle:
            self.rd_idle_at = cycle + self.rng.randint(*self.idle_delay)
        if seen["wr_stop"]:
            self.done_at = None
        if seen["wr_stop"] and self.wr_idle_at is None and not self.wr_idle:
            self.wr_idle_at = cycle + self.rng.randint(*self.idle_delay)
            self.returns = []

        # Pixels taken only when valid
        take = seen["px_take"]
        for lane in range(4):
            if (take >> lane) & 1:
                assert self.valid_now[lane], f"cycle {cycle}: take on {STREAMS[lane]} without valid"
                run.taken[lane] += 1

        # Queue take when the rule allows it, and only then
        may_take = (self.state == "idle" and self.queue and self.enable and not self.halted and
                    not self.aborting and not self.driven.get("abort") and self.driven["rd_idle"]
                    and self.driven["wr_idle"])

        # This cycle's issue, teardown and flags from the stimulus
        self.model_cycle(seen, cycle)
        assert seen["queue_ready"] == int(bool(may_take)), (
            f"cycle {cycle}: queue ready {seen['queue_ready']}, expected {int(bool(may_take))}")
        if seen["queue_ready"]:
            self.taken_frame = self.queue.pop(0)
            self.take_cycle = cycle
            self.state_next = "run"
            self.previous = self.run
            self.run = Run(self.taken_frame, cycle + 1)
            self.runs.append(self.run)
            self.outstanding = 0
            self.returned = 0
            self.returns = []

        # Completion once every slot is out and every beat returned
        if (run is not None and self.state == "run" and run.issued == len(run.slots) and
                self.outstanding == 0 and not run.done_scheduled):
            run.done_scheduled = True
            self.done_at = cycle + self.rng.randint(*self.done_delay)
        self.state = self.state_next

    def check_slot(self, cycle):
        run = self.run
        expected = run.next_slot()
        assert expected is not None, f"cycle {cycle}: slot after the last one"
        x, y, flush = expected
        got = (self.read("slot_x"), self.read("slot_y"), self.read("slot_flush"))
        assert got == (x, y, int(flush)), f"cycle {cycle}: slot {got}, expected {expected}"
        samples = [self.read(f"slot_{name}") for name in STREAMS]
        if flush:
            want = [0, 0, 0, 0]
        else:
            index = y * run.frame["width"] + x
            want = [self.pixel(run, lane, index) if run.used[lane] else 0 for lane in range(4)]
        assert samples == want, f"cycle {cycle}: slot ({x}, {y}) samples {samples}, expected {want}"
        run.issued += 1
        self.last_issue = cycle - 1
        if run.first_slot is None:
            run.first_slot = cycle
        run.last_slot = cycle
        if takes_credit(x, y):
            run.beats += 1
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
            assert self.outstanding <= OUT_BEATS, (
                f"cycle {cycle}: {self.outstanding} beats outstanding, above {OUT_BEATS}")
            heapq.heappush(self.returns, cycle + self.rng.randint(*self.credit_delay))
        if run.issued == len(run.slots):
            self.dut._log.info("frame %d: last slot at cycle %d", run.frame["frame_id"], cycle)

    def check_state(self, seen, cycle):
        run = self.run
        pulses = {kind for kind in ("done", "error", "abort_done") if seen[kind]}
        when, expected = self.expect_end
        if when != cycle:
            expected = set()
        assert pulses == expected, f"cycle {cycle}: end pulses {pulses}, expected {expected}"
        if "error" in pulses:
            got = (self.read("error_stream"), self.read("error_resp"), self.read("error_id"))
            want = (*run.error, run.frame["frame_id"])
            assert got == want, f"cycle {cycle}: error {got}, expected {want}"
        if "done" in pulses:
            assert self.read("done_id") == run.frame["frame_id"], f"cycle {cycle}: done id"
        if run is not None and run.end is None and self.state == "idle":
            run.end = cycle
            run.pulses = pulses
            self.dut._log.info("frame %d: %s at cycle %d", run.frame["frame_id"],
                               " and ".join(sorted(pulses)), cycle)
        if "abort_done" in pulses:
            self.queue.clear()
        assert seen["halted"] == self.halted, f"cycle {cycle}: halted {seen['halted']}"
        assert seen["aborting"] == self.aborting, f"cycle {cycle}: aborting {seen['aborting']}"
        busy = int(self.state != "idle")
        for name in ("busy", "run_valid", "cfg_active"):
            assert seen[name] == busy, f"cycle {cycle}: {name} {seen[name]}, expected {busy}"
        stopping = int(self.state == "teardown")
        assert seen["rd_stop"] == stopping and seen["wr_stop"] == stopping, (
            f"cycle {cycle}: stop {seen['rd_stop']}/{seen['wr_stop']}, expected {stopping}")
        if busy:
            assert self.read("run_bank") == run.frame["bank"], f"cycle {cycle}: run bank"

    def start_frame(self, seen, cycle):
        assert self.take_cycle == cycle - 1, f"cycle {cycle}: start not one cycle after the take"
        assert seen["cfg_start"], f"cycle {cycle}: no start one cycle after the take"
        assert self.read("cfg_frame") == pack_frame(self.taken_frame), \
            f"cycle {cycle}: running frame differs from the queue entry"
        assert seen["rd_start"] and seen["wr_start"], f"cycle {cycle}: DMA starts missing"
        previous = self.previous
        if previous is not None and previous.wr_done_cycle is not None:
            gap = cycle - previous.wr_done_cycle
            if previous.end == previous.wr_done_cycle + 1 and self.take_cycle == previous.end:
                self.gaps.append(gap)
                assert gap <= FRAME_GAP, f"cycle {cycle}: start {gap} cycles after wr.done"
        frame = self.taken_frame
        self.dut._log.info("frame %d: %dx%d, %d exposures, reference %s, start at cycle %d",
                           frame["frame_id"], frame["width"], frame["height"], frame["exposures"],
                           "on" if frame["ref_enable"] else "off", cycle)

    def model_cycle(self, seen, cycle):
        """What frame control must do in this cycle and show in the next"""
        run = self.run
        driven = self.driven
        error_now = driven.get("rd_error", 0) or driven.get("wr_error", 0)
        abort_now = driven.get("abort", 0)
        resume_now = driven.get("resume", 0)
        ends = set()
        self.state_next = self.state

        # Issue of the next slot
        issuing = self.state == "run" and run.next_slot() is not None
        self.expect_issue = 0
        self.issue_detail = "no slot to issue"
        if issuing:
            x, y, flush = run.next_slot()
            free = OUT_BEATS - run.beats + (self.returned - self.credit_now)
            needs_credit = takes_credit(x, y)
            pixels = flush or all(self.valid_now[lane] for lane in range(4) if run.used[lane])
            self.expect_issue = int(pixels and (not needs_credit or free > 0))
            self.issue_detail = f"slot ({x}, {y}), {free} credits free, valid {self.valid_now}"
            if not flush:
                for lane in range(4):
                    if run.used[lane] and not self.valid_now[lane]:
                        run.waits[lane] += 1
            if needs_credit and free == 0:
                run.wait_out += 1
        used = sum(1 << lane for lane in range(4) if run is not None and run.used[lane])
        want_take = used if self.expect_issue and not run.next_slot()[2] else 0
        assert seen["px_take"] == want_take, \
            f"cycle {cycle}: take {seen['px_take']:04b}, expected {want_take:04b}"

        # Completion, the first error, abort and the end of teardown
        if self.state in ("run", "teardown") and error_now and run.error is None:
            if driven.get("rd_error"):
                run.error = (driven["rd_error_stream"], driven["rd_error_resp"])
            else:
                run.error = (driven["wr_error_stream"], driven["wr_error_resp"])
        if self.state == "run":
            if driven["wr_done"] and not error_now:
                run.error = None
                run.wr_done_cycle = cycle
                ends = {"done", "abort_done"} if abort_now else {"done"}
                self.state_next = "idle"
            elif error_now or abort_now:
                run.stop_cycle = cycle
                run.aborted = bool(abort_now)
                self.state_next = "teardown"
        elif self.state == "teardown":
            run.aborted = run.aborted or bool(abort_now)
            if driven["rd_idle"] and driven["wr_idle"] and cycle - self.last_issue >= PIPE_DRAIN:
                ends = {"abort_done"} if run.aborted else set()
                if run.error is not None:
                    ends.add("error")
                self.state_next = "idle"
                self.halted_next = int(run.error is not None and not run.aborted)
        elif abort_now:
            ends = {"abort_done"}

        # Halted and aborting in the next cycle
        if self.state == "teardown" and self.state_next == "idle":
            self.halted = self.halted_next
        elif self.state == "idle" and (abort_now or resume_now):
            self.halted = 0
        aborting_end = self.expect_end[0] == cycle and "abort_done" in self.expect_end[1]
        self.aborting = int((self.aborting and not aborting_end) or bool(abort_now))
        self.expect_end = (cycle + 1, ends)


async def setup(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def check_frames(bench, runs):
    for run in runs:
        assert run.issued == len(run.slots), (
            f"frame {run.frame['frame_id']}: {run.issued} slots of {len(run.slots)}")
        assert run.pulses == {"done"}, f"frame {run.frame['frame_id']}: ended with {run.pulses}"


@cocotb.test()
async def test_frame_sizes(dut):
    """Slot sequence of several sizes, exposure counts and reference settings"""
    bench = await setup(dut, seed=11)
    shapes = [(16, 8, 1, 0), (16, 8, 3, 1), (22, 10, 2, 1), (18, 8, 3, 0), (34, 12, 1, 1),
              (30, 8, 2, 0)]
    for number, (width, height, exposures, ref_enable) in enumerate(shapes):
        bench.push(bench.frame(width, height, exposures, ref_enable, frame_id=0x100 + number))
    for count in range(1, len(shapes) + 1):
        if count == 3:
            bench.gap = [0.0, 0.5, 0.1, 0.7]
        await bench.finish(count)
    await bench.settle()
    check_frames(bench, bench.runs)
    assert len(bench.runs) == len(shapes)
    assert bench.gaps and max(bench.gaps) <= FRAME_GAP
    dut._log.info("frame gaps from wr.done to the next start: %s cycles", bench.gaps)
    for run in bench.runs:
        dut._log.info("frame %d: %d cycles, stream waits %s, credit waits %d",
                      run.frame["frame_id"], run.end - run.start, run.waits, run.wait_out)
    assert any(run.waits[0] for run in bench.runs), "no stream wait was exercised"


@cocotb.test()
async def test_credit_gating(dut):
    """Credits: never more than OUT_BEATS held, a stall over the flush rows, slow returns"""
    bench = await setup(dut, seed=23)
    bench.gap = [0.0, 0.0, 0.0, 0.0]
    bench.credit_delay = (600, 900)
    bench.push(bench.frame(128, 12, 3, 1, frame_id=0x200))
    await bench.finish(1)
    run = bench.runs[0]
    assert run.wait_out > 0, "the credit limit was never reached"
    assert bench.max_outstanding == OUT_BEATS, f"{bench.max_outstanding} beats held at most"

    # Hold every return while the flush rows are issued
    bench.credit_delay = (100, 200)
    hold = {}

    def flush_row_stall(b):
        run = b.run
        if run is None or b.state != "run" or run.issued < run.frame["height"] * (run.frame["width"] + 2):
            return False
        first = hold.setdefault(run.start, b.cycle)
        return b.cycle < first + 600

    bench.credit_hold = flush_row_stall
    bench.push(bench.frame(256, 10, 2, 1, frame_id=0x201))
    await bench.finish(2)
    await bench.settle()
    check_frames(bench, bench.runs)
    assert bench.stalls_seen > 0, "the credit stall never held a return"
    assert bench.runs[1].wait_out > 0, "the flush rows never waited for a credit"
    dut._log.info("credit waits %d and %d, returns held in %d cycles", run.wait_out,
                  bench.runs[1].wait_out, bench.stalls_seen)


@cocotb.test()
async def test_wide_frame(dut):
    """Width 640: 80 beats a row, more than the buffer holds, completes without deadlock"""
    bench = await setup(dut, seed=37)
    bench.gap = [0.05, 0.05, 0.05, 0.05]
    bench.credit_delay = (500, 700)
    bench.push(bench.frame(640, 8, 3, 1, frame_id=0x300))
    bench.push(bench.frame(640, 8, 1, 0, frame_id=0x301))
    await bench.finish(1, limit=40_000)
    bench.credit_delay = (8, 24)
    await bench.finish(2, limit=40_000)
    await bench.settle()
    check_frames(bench, bench.runs)
    first = bench.runs[0]
    assert first.wait_out > 0, "the credits never ran out"
    dut._log.info("640x8: %d cycles for %d slots, credit waits %d", first.end - first.start,
                  len(first.slots), first.wait_out)


@cocotb.test()
async def test_error_halt_resume(dut):
    """A read error tears the frame down and halts, resume starts the queued frame"""
    bench = await setup(dut, seed=41)
    bench.push(bench.frame(32, 8, 3, 1, frame_id=0x400))
    bench.push(bench.frame(16, 8, 2, 0, frame_id=0x401))
    await bench.until(lambda: bench.run is not None and bench.run.issued >= 150, "slot 150")
    bench.request(rd_error=1, rd_error_stream=STREAM_E2, rd_error_resp=SLVERR)
    await bench.finish(1)
    failed = bench.runs[0]
    assert failed.pulses == {"error"}
    assert bench.halted == 1
    await bench.cycles(50)
    assert len(bench.runs) == 1, "a frame started while halted"
    bench.request(resume=1)
    await bench.finish(2)
    await bench.settle()
    check_frames(bench, bench.runs[1:])

    # Write and read errors in one cycle: the read stream is captured
    bench.push(bench.frame(24, 8, 1, 1, frame_id=0x402))
    await bench.until(lambda: len(bench.runs) == 3 and bench.run.issued >= 60, "slot 60")
    bench.request(wr_error=1, wr_error_stream=STREAM_OUT, wr_error_resp=DECERR, rd_error=1,
                  rd_error_stream=STREAM_REF, rd_error_resp=DECERR)
    await bench.finish(3)
    assert bench.runs[2].error == (STREAM_REF, DECERR)
    assert bench.runs[2].pulses == {"error"}

    # A later error of the same teardown is not captured
    bench.request(resume=1)
    bench.push(bench.frame(16, 8, 2, 1, frame_id=0x403))
    await bench.until(lambda: len(bench.runs) == 4 and bench.run.issued >= 30, "slot 30")
    bench.request(wr_error=1, wr_error_stream=STREAM_STATS, wr_error_resp=SLVERR)
    await bench.cycles(3)
    bench.request(rd_error=1, rd_error_stream=0, rd_error_resp=DECERR)
    await bench.finish(4)
    assert bench.runs[3].error == (STREAM_STATS, SLVERR)
    bench.request(resume=1)
    await bench.settle()
    await bench.cycles(2)
    assert bench.halted == 0


@cocotb.test()
async def test_abort(dut):
    """Abort mid-frame, while idle, while halted, with resume, at completion and with an error"""
    bench = await setup(dut, seed=53)

    # Mid-frame: teardown, abort-done, queue emptied, not halted
    bench.push(bench.frame(32, 10, 3, 1, frame_id=0x500))
    bench.push(bench.frame(16, 8, 1, 0, frame_id=0x501))
    await bench.until(lambda: bench.run is not None and bench.run.issued >= 100, "slot 100")
    bench.request(abort=1)
    await bench.finish(1)
    assert bench.runs[0].pulses == {"abort_done"}
    await bench.settle()
    assert not bench.queue and bench.halted == 0

    # Idle: abort-done in the next cycle
    await bench.cycles(5)
    bench.request(abort=1)
    await bench.cycles(3)
    await bench.settle()

    # Halted: abort clears the halt, and abort with resume in one write
    for requests in ({"abort": 1}, {"abort": 1, "resume": 1}):
        bench.push(bench.frame(16, 8, 2, 1))
        await bench.until(lambda: bench.run is not None and bench.state == "run" and
                          bench.run.issued >= 40, "slot 40")
        bench.request(wr_error=1, wr_error_stream=STREAM_OUT, wr_error_resp=SLVERR)
        await bench.settle()
        assert bench.halted == 1
        bench.push(bench.frame(16, 8, 1, 1))
        await bench.cycles(10)
        bench.request(**requests)
        await bench.cycles(3)
        await bench.settle()
        assert bench.halted == 0 and not bench.queue

    # Abort in the cycle of completion: the frame completes, then the abort finds it idle
    started = len(bench.runs)
    bench.push(bench.frame(16, 8, 3, 0))
    bench.abort_with_done = True
    await bench.finish(started + 1)
    assert bench.runs[-1].pulses == {"done", "abort_done"}
    await bench.settle()

    # Abort and error in one cycle: both pulses, not halted
    started = len(bench.runs)
    bench.push(bench.frame(20, 8, 2, 1))
    await bench.until(lambda: len(bench.runs) > started and bench.run.issued >= 70, "slot 70")
    bench.request(abort=1, rd_error=1, rd_error_stream=1, rd_error_resp=SLVERR)
    await bench.finish(started + 1)
    assert bench.runs[-1].pulses == {"error", "abort_done"}
    await bench.settle()
    assert bench.halted == 0

    # Abort during an error teardown
    started = len(bench.runs)
    bench.push(bench.frame(20, 8, 1, 0))
    await bench.until(lambda: len(bench.runs) > started and bench.run.issued >= 70, "slot 70")
    bench.request(wr_error=1, wr_error_stream=STREAM_OUT, wr_error_resp=DECERR)
    await bench.cycles(10)
    bench.request(abort=1)
    await bench.finish(started + 1)
    assert bench.runs[-1].pulses == {"error", "abort_done"}
    await bench.settle()
    assert bench.halted == 0


@cocotb.test()
async def test_enable(dut):
    """No frame is taken while enable is clear, and the queue order holds"""
    bench = await setup(dut, seed=61)
    bench.enable = 0
    bench.push(bench.frame(16, 8, 1, 0, frame_id=0x600))
    bench.push(bench.frame(16, 8, 2, 1, frame_id=0x601))
    await bench.cycles(40)
    assert not bench.runs, "a frame started with enable clear"
    bench.enable = 1
    await bench.until(lambda: bench.runs, "first start")
    bench.enable = 0
    await bench.finish(1)
    await bench.cycles(40)
    assert len(bench.runs) == 1, "the running frame did not complete alone"
    bench.enable = 1
    await bench.finish(2)
    assert [run.frame["frame_id"] for run in bench.runs] == [0x600, 0x601]
    check_frames(bench, bench.runs)


@cocotb.test()
async def test_full_rate(dut):
    """With pixels and credits always there, one slot issues every cycle of the frame"""
    bench = await setup(dut, seed=71)
    bench.gap = [0.0, 0.0, 0.0, 0.0]
    bench.credit_delay = (8, 24)
    bench.push(bench.frame(min(640, MAX_WIDTH), 16, 3, 1, frame_id=0x700))
    bench.push(bench.frame(MAX_WIDTH, 8, 2, 1, frame_id=0x701))
    await bench.finish(2, limit=60_000)
    check_frames(bench, bench.runs)
    for run in bench.runs:
        span = run.last_slot - run.first_slot + 1
        assert span == len(run.slots), f"{len(run.slots)} slots took {span} cycles"
        assert run.waits == [0, 0, 0, 0] and run.wait_out == 0
        width = run.frame["width"]
        height = run.frame["height"]
        dut._log.info("%dx%d: %d slots in %d cycles, first slot %d cycles after start, "
                      "%.3f output pixels a cycle from start to done", width, height,
                      len(run.slots), span, run.first_slot - run.start,
                      width * height / (run.end - run.start))


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset with a frame running and credits held, then a clean frame"""
    bench = await setup(dut, seed=83)
    bench.credit_delay = (200, 300)
    bench.push(bench.frame(64, 12, 3, 1, frame_id=0x800))
    bench.push(bench.frame(32, 8, 2, 0, frame_id=0x801))
    await bench.until(lambda: bench.run is not None and bench.run.issued >= 400, "slot 400")
    bench.queue.clear()
    bench.reset_cycles = 4
    await bench.until(lambda: bench.reset_cycles == 0, "reset release")
    await bench.cycles(3)
    assert bench.runs[0].pulses == {"reset"}
    bench.credit_delay = (4, 40)
    bench.push(bench.frame(32, 8, 2, 0, frame_id=0x802))
    await bench.finish(2)
    check_frames(bench, bench.runs[1:])


@cocotb.test()
async def test_random(dut):
    """Random frames with errors, aborts, resumes and enable changes at random times"""
    bench = await setup(dut, seed=97)
    rng = random.Random(1234)
    frames = 50
    pushed = 0
    events = {}
    while True:
        await bench.cycles(1)
        if pushed < frames and len(bench.queue) < 2 and rng.random() < 0.05:
            bench.push(bench.frame(2 * rng.randint(8, 40), 2 * rng.randint(4, 8), rng.randint(1, 3),
                                   rng.randint(0, 1)))
            pushed += 1
            bench.gap = [rng.choice((0.0, 0.1, 0.4)) for _ in range(4)]
            bench.credit_delay = rng.choice(((2, 10), (4, 60), (100, 400)))
        if pushed >= frames and not bench.queue and bench.state == "idle" and not bench.halted:
            break
        roll = rng.random()
        if bench.state == "run" and roll < 0.0004:
            kind = rng.choice(("rd", "wr", "abort", "both", "abort_error"))
            if kind in ("rd", "both", "abort_error"):
                bench.request(rd_error=1, rd_error_stream=rng.randint(0, 3),
                              rd_error_resp=rng.choice((SLVERR, DECERR)))
            if kind in ("wr", "both"):
                bench.request(wr_error=1, wr_error_stream=rng.choice((STREAM_OUT, STREAM_STATS)),
                              wr_error_resp=rng.choice((SLVERR, DECERR)))
            if kind in ("abort", "abort_error"):
                bench.request(abort=1)
            events[kind] = events.get(kind, 0) + 1
        elif bench.state == "run" and roll < 0.0006 and not bench.abort_with_done:
            bench.abort_with_done = True
            events["abort_at_done"] = events.get("abort_at_done", 0) + 1
        elif bench.state == "teardown" and roll < 0.004:
            bench.request(abort=1)
            events["teardown_abort"] = events.get("teardown_abort", 0) + 1
        elif bench.halted and roll < 0.01:
            kind = rng.choice(("resume", "abort", "abort_resume"))
            bench.request(**{"resume": int("resume" in kind), "abort": int("abort" in kind)})
            events[kind] = events.get(kind, 0) + 1
        elif bench.state == "idle" and roll < 0.001:
            bench.request(abort=1)
            events["idle_abort"] = events.get("idle_abort", 0) + 1
        elif roll > 0.999:
            bench.enable ^= 1
            events["enable"] = events.get("enable", 0) + 1
        if not bench.enable and rng.random() < 0.01:
            bench.enable = 1
    await bench.cycles(PIPE_DRAIN * 2)
    ends = {}
    for run in bench.runs:
        key = " and ".join(sorted(run.pulses))
        ends[key] = ends.get(key, 0) + 1
    dut._log.info("%d frames ran in %d cycles, ends %s, events %s", len(bench.runs), bench.cycle,
                  ends, events)
    for kind in ("done", "error", "abort_done", "abort_done and error", "abort_done and done"):
        assert ends.get(kind, 0) > 0, f"no frame ended with {kind}"
    assert ends["done"] >= len(bench.runs) // 2, "fewer than half the frames completed"


@cocotb.test()
async def test_start_waits_for_idle(dut):
    """A queued frame starts only once both DMA sides are idle after the previous frame"""
    bench = await setup(dut, seed=101)
    for lag in ((0, 6), (9, 0), (3, 3)):
        bench.idle_lag = lag
        first = len(bench.runs)
        bench.push(bench.frame(16, 8, 2, 1))
        bench.push(bench.frame(18, 8, 3, 0))
        await bench.finish(first + 2)
        await bench.settle()
        gap = bench.runs[first + 1].start - bench.runs[first].wr_done_cycle
        # The take comes in the first cycle after wr.done with both sides idle, the start a cycle later
        assert gap == max(1, *lag) + 1, f"idle lag {lag}: start {gap} cycles after wr.done"
        dut._log.info("idle lag %s: start %d cycles after wr.done", lag, gap)
    check_frames(bench, bench.runs)


@cocotb.test()
async def test_abort_edges(dut):
    """Abort in a cycle that would take a frame, and abort while waiting for a credit"""
    bench = await setup(dut, seed=113)

    # Enable and abort arrive together with a frame queued: no take
    bench.enable = 0
    bench.push(bench.frame(16, 8, 1, 0))
    await bench.cycles(10)
    bench.enable = 1
    bench.request(abort=1)
    await bench.cycles(3)
    await bench.settle()
    assert not bench.runs and not bench.queue, "a frame was taken in the cycle of an abort"

    # Abort while the next slot waits for a credit: the wait counter stops with the issue
    bench.credit_hold = lambda b: True
    bench.gap = [0.0, 0.0, 0.0, 0.0]
    bench.push(bench.frame(64, 16, 3, 1))
    await bench.until(lambda: bench.run is not None and bench.run.wait_out >= 20, "credit wait")
    bench.request(abort=1)
    await bench.finish(1)
    await bench.settle()
    run = bench.runs[0]
    assert run.pulses == {"abort_done"}
    dut._log.info("credit waits %d before the abort, %d beats held", run.wait_out, run.beats)
    bench.credit_hold = None

    # Error while the next slot waits for a pixel: the stream wait stops with the issue
    bench.stream_hold = [False, True, False, False]
    bench.push(bench.frame(32, 8, 2, 1))
    await bench.until(lambda: len(bench.runs) == 2 and bench.run.waits[1] >= 20, "E1 wait")
    bench.request(rd_error=1, rd_error_stream=1, rd_error_resp=SLVERR)
    await bench.finish(2)
    assert bench.runs[1].pulses == {"error"}
    bench.stream_hold = [False, False, False, False]
    bench.request(resume=1)
    await bench.settle()
