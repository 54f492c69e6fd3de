# Register writes that meet a change of state

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge  # noqa: E402

from sqbmodel import gen  # noqa: E402
from sqbmodel.packer import CONV_PLANE8, SCORE, Layer  # noqa: E402

from sqbtb import CAND_BASE, FRAME_BASE, JOB_BASE, WT_BASE, Resp, Testbench  # noqa: E402
from sqbtb import regs  # noqa: E402
from sqbtb.builds import model_build  # noqa: E402
from sqbtb.network import Job, Runner  # noqa: E402

WIDTH, HEIGHT = 9, 7
CAND_THRESH = 100
WT_BASE_MOVED = WT_BASE + 0x0010_0000
JOB_BASE_MOVED = JOB_BASE + 0x4000
DBG_LINE_UNUSED = 1 << 15 | 0x7FF0


def high(signal):
    return str(signal.value) == "1"


class Probe:
    """Per cycle, the register write that the port decodes and the state that meets it."""

    def __init__(self, tb, origin=0):
        self.tb = tb
        self.origin = origin
        host = tb.dut.u_host
        self.regs = host.u_regs
        self.fetch = host.u_job_fetch
        self.writes = []
        self.events = {name: [] for name in ("accept", "busy_clear", "handover", "fetch",
                                             "ring_quiet", "queue_quiet")}
        self.offered = []
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    async def _run(self):
        regs_ = self.regs
        was_busy = False
        was_ring_quiet = False
        was_queue_quiet = False
        while True:
            await RisingEdge(self.tb.dut.clk)
            await ReadOnly()
            cycle = self.tb.cycle - self.origin
            if high(regs_.pick_write):
                self.writes.append((cycle, int(regs_.word_addr.value)))
            if high(self.tb.dut.s_axil_awvalid):
                self.offered.append((cycle, int(self.tb.dut.s_axil_awaddr.value)))
            busy = high(regs_.busy)
            idle = not high(regs_.enable) and not busy
            indices = [int(regs_.job_prod.value), int(regs_.job_fetch.value), int(regs_.job_cons.value)]
            ring_quiet = idle and len(set(indices)) == 1
            queue_quiet = idle and high(regs_.evq_drained)
            marks = {
                "accept": high(regs_.job_start),
                "busy_clear": was_busy and not busy,
                "handover": high(self.fetch.handover),
                "fetch": high(self.fetch.start_read),
                "ring_quiet": ring_quiet and not was_ring_quiet,
                "queue_quiet": queue_quiet and not was_queue_quiet,
            }
            for name, seen in marks.items():
                if seen:
                    self.events[name].append(cycle)
            was_busy, was_ring_quiet, was_queue_quiet = busy, ring_quiet, queue_quiet

    def decoded(self, name):
        address = regs.REGISTERS[name]
        return [cycle for cycle, seen in self.writes if seen == address]


class Meeting:
    """Replay one scenario from reset, landing a register write a set number of cycles after an
    event. The memory answers without random stalls, so every replay runs the same cycles."""

    def __init__(self, dut, seed):
        self.tb = Testbench(dut, seed=seed, r_stall=0.0, b_stall=0.0)
        self.seed = seed
        self.latency = None
        self.origin = 0

    async def start(self, job_ring=8, wt_base=WT_BASE):
        """Reset the block from a clock edge and count cycles from there."""
        tb = self.tb
        await RisingEdge(tb.dut.clk)
        self.origin = tb.cycle
        await tb.start(job_ring=job_ring, event_queue=16, wt_base=wt_base, cand_thresh=CAND_THRESH,
                       watchdog=400_000)
        self.runner = Runner(tb, model_build(), cand_thresh=CAND_THRESH)
        rng = np.random.default_rng(self.seed)
        layers = [Layer(CONV_PLANE8, k=3, cout=32), Layer(SCORE, k=1, cout=3, cand=1)]
        await self.runner.program(gen.chain(rng, self.runner.build, layers, bias_range=(100, 200)))
        self.frames = [gen.random_frame(rng, HEIGHT, WIDTH) for _ in range(4)]
        tb.dram.reads.clear()
        tb.dram.writes.clear()
        latency = await self._measure_latency()
        assert self.latency in (None, latency), f"the write latency changed to {latency}"
        self.latency = latency

    async def _measure_latency(self):
        """Cycles from a write call on an idle port to its decode, on a read-only register."""
        probe = Probe(self.tb, self.origin)
        await RisingEdge(self.tb.dut.clk)
        called = self.tb.cycle - self.origin
        assert await self.tb.regs.write_raw(regs.REGISTERS["ID"], 0) == Resp.OKAY
        probe.stop()
        (decoded,) = probe.decoded("ID")
        return decoded - called

    def descriptor(self, number):
        return self.runner.descriptor(WIDTH, HEIGHT, frame_base=FRAME_BASE + 0x1000 * number,
                                      cand_base=CAND_BASE + 0x1000 * number)

    async def submit(self, number):
        return await self.runner.submit(self.descriptor(number), self.frames[number])

    async def land(self, probe, event, nth, name, value, delta):
        """Write value to name so that it is decoded delta cycles after the nth event, and
        return its response. The event cycle comes from a replay without the write."""
        target = self.reference[(event, nth)] + delta
        call = self.origin + target - self.latency
        assert self.tb.cycle < call, f"the write was due at cycle {call}, now {self.tb.cycle}"
        while self.tb.cycle < call:
            await RisingEdge(self.tb.dut.clk)
        resp = await self.tb.regs.write_raw(regs.REGISTERS[name], value)
        seen = probe.events[event]
        assert len(seen) > nth, f"no {event} event {nth} in the replay"
        decoded = [cycle for cycle in probe.decoded(name) if abs(cycle - target) < 8]
        assert decoded == [target], f"{name} decoded at {decoded}, wanted {target}"
        assert seen[nth] == self.reference[(event, nth)], \
            f"{event} moved from cycle {self.reference[(event, nth)]} to {seen[nth]} in the replay"
        self.tb.log.info("%s 0x%x decoded %+d cycles from %s at cycle %d: %s", name, value, delta,
                         event, seen[nth], Resp(resp).name)
        return resp

    async def finish(self, jobs):
        failures = []
        for job in jobs:
            errors = await self.runner.finish(job, check_maps=job is jobs[-1])
            failures += [f"job {job.index}: {text}" for text in errors]
        assert not failures, "; ".join(failures)
        self.tb.check_axi()

    async def no_more_events(self, cycles=2000):
        await self.tb.cycles(cycles)
        extra = self.tb.events.take()
        assert extra is None, f"an event beyond the posted jobs: {extra}"


async def record(meeting, scenario, events):
    """Run the scenario once without the write and keep the cycle of each event."""
    # Start once before the reference, because the first start after the clock starts ends one
    # cycle later than every start after it
    await meeting.start()
    probe = await scenario(meeting)
    await meeting.tb.cycles(3000)
    probe.stop()
    meeting.reference = {}
    for event, count in events:
        seen = probe.events[event]
        assert len(seen) >= count, f"the scenario gives {len(seen)} {event} events, wanted {count}"
        for nth in range(count):
            meeting.reference[(event, nth)] = seen[nth]
    meeting.tb.log.info("reference cycles: %s", meeting.reference)


async def one_job(meeting, job_ring=8):
    """Post one job on an enabled block and return at once."""
    await meeting.start(job_ring=job_ring)
    probe = Probe(meeting.tb, meeting.origin)
    meeting.jobs = [await meeting.submit(0)]
    return probe


@cocotb.test()
async def weights_base_at_accept(dut):
    """WT_BASE written in the cycle a job is accepted is stored and the job uses the old base.
    Written one cycle later, or in the cycle BUSY clears, it is refused. One cycle after BUSY
    clears it is stored."""
    meeting = Meeting(dut, seed=91)
    await record(meeting, one_job, (("accept", 1), ("busy_clear", 1)))
    tb = meeting.tb

    # Land the write on the acceptance and the cycle after
    for delta, want in ((0, Resp.OKAY), (1, Resp.SLVERR)):
        probe = await one_job(meeting)
        resp = await meeting.land(probe, "accept", 0, "WT_BASE", WT_BASE_MOVED, delta)
        assert resp == want, f"WT_BASE at accept {delta:+d} answered {Resp(resp).name}"
        await meeting.finish(meeting.jobs)
        probe.stop()
        moved = tb.dram.reads_in(WT_BASE_MOVED, WT_BASE_MOVED + 0x10000)
        assert not moved, "the accepted job read weights from the new base"
        kept = WT_BASE_MOVED if want == Resp.OKAY else WT_BASE
        assert await tb.regs.read("WT_BASE") == kept

    # Land the write on BUSY clearing and the cycle after
    for delta, want in ((0, Resp.SLVERR), (1, Resp.OKAY)):
        probe = await one_job(meeting)
        resp = await meeting.land(probe, "busy_clear", 0, "WT_BASE", WT_BASE_MOVED, delta)
        probe.stop()
        assert resp == want, f"WT_BASE at BUSY clear {delta:+d} answered {Resp(resp).name}"
        await meeting.finish(meeting.jobs)
        kept = WT_BASE_MOVED if want == Resp.OKAY else WT_BASE
        assert await tb.regs.read("WT_BASE") == kept


@cocotb.test()
async def candidate_threshold_at_accept(dut):
    """CAND_THRESH written in the cycle a job is accepted is stored and that job uses it.
    Written one cycle later, it is refused and the job uses the old value."""
    meeting = Meeting(dut, seed=92)
    await record(meeting, one_job, (("accept", 1),))
    tb = meeting.tb
    raised = CAND_THRESH + 60

    for delta, want in ((0, Resp.OKAY), (1, Resp.SLVERR)):
        probe = await one_job(meeting)
        (job,) = meeting.jobs
        used = raised if want == Resp.OKAY else CAND_THRESH
        other = CAND_THRESH if used == raised else raised
        meeting.runner.cand_thresh = used
        job.result = meeting.runner.expect(job.desc, job.image, job.index)
        meeting.runner.cand_thresh = other
        contrast = meeting.runner.expect(job.desc, job.image, job.index)
        meeting.runner.cand_thresh = CAND_THRESH
        assert len(job.result.candidates) != len(contrast.candidates), \
            "both thresholds give the same candidates, so the case cannot tell them apart"

        resp = await meeting.land(probe, "accept", 0, "CAND_THRESH", raised, delta)
        probe.stop()
        assert resp == want, f"CAND_THRESH at accept {delta:+d} answered {Resp(resp).name}"
        await meeting.finish(meeting.jobs)
        tb.log.info("the job wrote %d candidates, as with CAND_THRESH %d",
                    len(job.result.candidates), used)
        assert await tb.regs.read("CAND_THRESH") == used


@cocotb.test()
async def producer_at_accept_and_fetch(dut):
    """JOB_PROD written in the cycle a job is accepted, and in the cycles around a descriptor
    fetch decision, is stored, and every posted job runs once."""

    async def two_jobs(meeting):
        await meeting.start(job_ring=8)
        probe = Probe(meeting.tb, meeting.origin)
        meeting.jobs = [await meeting.submit(number) for number in range(2)]
        return probe

    meeting = Meeting(dut, seed=93)
    await record(meeting, two_jobs, (("accept", 2), ("fetch", 2)))
    tb = meeting.tb
    cases = [("accept", 0, 0), ("accept", 1, 0), ("fetch", 1, -1), ("fetch", 1, 0), ("fetch", 1, 1)]
    for event, nth, delta in cases:
        probe = await two_jobs(meeting)
        desc = meeting.descriptor(2)
        third = meeting.runner.expect(desc, meeting.frames[2], 2)
        await meeting.runner.prepare(desc, meeting.frames[2])
        tb.jobs.place(desc, 2)
        resp = await meeting.land(probe, event, nth, "JOB_PROD", 3, delta)
        assert resp == Resp.OKAY, f"JOB_PROD at {event} {nth} {delta:+d} answered {Resp(resp).name}"
        tb.jobs.producer = 3
        job = Job(desc, meeting.frames[2], third, 2)
        meeting.runner.frame = third.frame
        await meeting.finish(meeting.jobs + [job])
        await meeting.no_more_events()
        probe.stop()

        # Check the slots were read once each and in order, so the new one came after the fetch
        slot_reads = [b.address for b in tb.dram.reads_in(JOB_BASE, JOB_BASE + 32 * 8)]
        want = [tb.jobs.slot_address(slot) for slot in range(3)]
        assert slot_reads == want, f"descriptor reads {[hex(a) for a in slot_reads]}"


@cocotb.test()
async def producer_as_consumer_advances(dut):
    """On a full ring, a JOB_PROD write that needs the slot a handover frees is refused in the
    cycle of the handover and the next, and stored from the second cycle after it."""
    meeting = Meeting(dut, seed=94)
    await record(meeting, lambda m: one_job(m, job_ring=2), (("handover", 1),))
    tb = meeting.tb
    for delta, want in ((0, Resp.SLVERR), (1, Resp.SLVERR), (2, Resp.OKAY)):
        probe = await one_job(meeting, job_ring=2)
        desc = meeting.descriptor(1)
        second = meeting.runner.expect(desc, meeting.frames[1], 1)
        await meeting.runner.prepare(desc, meeting.frames[1])
        tb.jobs.place(desc, 1)
        resp = await meeting.land(probe, "handover", 0, "JOB_PROD", 0, delta)
        probe.stop()
        assert resp == want, f"JOB_PROD at handover {delta:+d} answered {Resp(resp).name}"
        jobs = meeting.jobs
        if want == Resp.OKAY:
            tb.jobs.producer = 0
            jobs = jobs + [Job(desc, meeting.frames[1], second, 1)]
            meeting.runner.frame = second.frame
        await meeting.finish(jobs)
        await meeting.no_more_events()
        assert await tb.regs.read("JOB_PROD") == tb.jobs.producer
        reads = len(tb.dram.reads_in(tb.jobs.slot_address(1), tb.jobs.slot_address(2)))
        assert reads == (want == Resp.OKAY), f"slot 1 read {reads} times"


@cocotb.test()
async def ring_and_queue_as_block_goes_idle(dut):
    """JOB_BASE and EVQ_BASE written in the cycle their rule comes to be met are refused, and
    stored one cycle later."""

    async def disabled_job(meeting):
        probe = await one_job(meeting)
        while not (await meeting.tb.regs.status())["BUSY"]:
            await meeting.tb.cycles(4)
        await meeting.tb.regs.control(enable=0)
        return probe

    meeting = Meeting(dut, seed=95)
    await record(meeting, disabled_job, (("ring_quiet", 1), ("queue_quiet", 1)))
    tb = meeting.tb
    events_moved = tb.events.base + 0x4000
    cases = [("ring_quiet", "JOB_BASE", JOB_BASE_MOVED, JOB_BASE),
             ("queue_quiet", "EVQ_BASE", events_moved, tb.events.base)]
    for event, name, value, old in cases:
        for delta, want in ((0, Resp.SLVERR), (1, Resp.OKAY)):
            probe = await disabled_job(meeting)
            resp = await meeting.land(probe, event, 0, name, value, delta)
            probe.stop()
            assert resp == want, f"{name} at {event} {delta:+d} answered {Resp(resp).name}"
            kept = value if want == Resp.OKAY else old
            assert await tb.regs.read(name) == kept
            await meeting.finish(meeting.jobs)


@cocotb.test()
async def debug_access_at_accept(dut):
    """A DBG_DATA write in the cycle a job is accepted either completes or gets SLVERR, and
    DBG_ADDR agrees with the outcome. One cycle later it gets SLVERR."""
    meeting = Meeting(dut, seed=96)
    await record(meeting, one_job, (("accept", 1),))
    tb = meeting.tb
    outcomes = {}
    for delta in (0, 1):
        probe = await one_job(meeting)
        assert await tb.regs.write_raw(regs.REGISTERS["DBG_ADDR"], DBG_LINE_UNUSED) == Resp.OKAY
        resp = await meeting.land(probe, "accept", 0, "DBG_DATA", 0x5A5A5A5A, delta)
        probe.stop()
        outcomes[delta] = Resp(resp).name
        pointer = await tb.regs.read("DBG_ADDR")
        assert pointer == DBG_LINE_UNUSED + (resp == Resp.OKAY), \
            f"DBG_ADDR 0x{pointer:x} after {Resp(resp).name}"
        assert resp in (Resp.OKAY, Resp.SLVERR)
        if delta == 1:
            assert resp == Resp.SLVERR, "a debug write while the job runs was not refused"
        await meeting.finish(meeting.jobs)
    tb.log.info("debug write outcomes: %s", outcomes)


@cocotb.test()
async def enable_after_size_write(dut):
    """CTRL.ENABLE offered in the cycle a JOB_SIZE write is decoded sees the size that write
    leaves: refused after a refused size, stored after an accepted one."""
    tb = Testbench(dut, seed=97, r_stall=0.0, b_stall=0.0)
    tb.watchdog(100_000)
    for size, want in ((1, Resp.SLVERR), (8, Resp.OKAY)):
        await tb.reset()
        tb.events.size = 8
        await tb.events.setup()
        await tb.regs.write("JOB_BASE", JOB_BASE)
        probe = Probe(tb)
        size_write = cocotb.start_soon(tb.regs.write_raw(regs.REGISTERS["JOB_SIZE"], size))
        enable_write = cocotb.start_soon(tb.regs.write_raw(regs.REGISTERS["CTRL"], 1))
        size_resp = await size_write
        enable_resp = await enable_write
        probe.stop()
        (size_cycle,) = probe.decoded("JOB_SIZE")
        (enable_cycle,) = probe.decoded("CTRL")
        offered = [cycle for cycle, address in probe.offered if address == regs.REGISTERS["CTRL"]]
        tb.log.info("JOB_SIZE %d decoded at %d (%s), CTRL offered from %d, decoded at %d (%s)", size,
                    size_cycle, Resp(size_resp).name, offered[0], enable_cycle, Resp(enable_resp).name)
        assert size_cycle in offered, "CTRL was not offered in the cycle the size write was decoded"
        assert size_resp == (Resp.SLVERR if size == 1 else Resp.OKAY)
        assert enable_resp == want, f"ENABLE after JOB_SIZE {size} answered {Resp(enable_resp).name}"
        assert await tb.regs.read("CTRL") == (want == Resp.OKAY)
        assert not (await tb.regs.status())["BUSY"]
