# Networks, frames and maps through the ports

from dataclasses import dataclass, field

import numpy as np

import sqbmodel
from sqbmodel import gen, layout, packer

from .env import CAND_BASE, FRAME_BASE, WT_BASE
from .regs import CAND_BYTES
from .ring import Candidate, EventEntry, expect_event


def runs(addresses):
    """Split sorted addresses into (start, count) runs of consecutive words."""
    spans = []
    for address in addresses:
        if spans and spans[-1][0] + spans[-1][1] == address:
            spans[-1][1] += 1
        else:
            spans.append([address, 1])
    return spans


async def load_network(tb, network, build, wt_base=WT_BASE):
    """Write the opcode entries and thresholds, and the weights into DRAM."""
    writes = packer.table_writes(network) + packer.threshold_writes(network)
    tb.log.info("loading %d layers (%d table writes)", len(network.layers), len(writes))
    for offset, value in writes:
        await tb.regs.write_addr(offset, value)
    total = 0
    for layer, weights in zip(network.layers, network.weights):
        if weights is None:
            continue
        blob = packer.pack_layer_weights(build, layer, weights)
        tb.dram.load(wt_base + packer.WT_UNIT * layer.wt, blob)
        total += len(blob)
    tb.log.info("weights: %d bytes from 0x%08x", total, wt_base)


def load_frame(tb, frame, base=FRAME_BASE, line_stride=None):
    frame = np.asarray(frame, dtype=np.uint8)
    height, width = frame.shape
    line_stride = line_stride or width
    tb.dram.load(base, packer.place_frame(frame, line_stride))
    return line_stride


async def preload_map(tb, words):
    """Write {debug address: word} into the scratchpad through the debug window."""
    addresses = sorted(words)
    tb.log.info("preloading %d words through the debug window", len(addresses))
    for start, count in runs(addresses):
        await tb.regs.debug_write(start, [words[start + i] for i in range(count)])


async def read_words(tb, addresses):
    values = {}
    for start, count in runs(sorted(addresses)):
        for i, value in enumerate(await tb.regs.debug_read(start, count)):
            values[start + i] = value
    return values


async def check_map(tb, expected, label="map"):
    """Read every word of an expected map and return the mismatches."""
    seen = await read_words(tb, expected.keys())
    wrong = [(a, expected[a], seen[a]) for a in sorted(expected) if seen[a] != expected[a]]
    tb.log.info("%s: %d words read, %d wrong", label, len(expected), len(wrong))
    for address, want, got in wrong[:8]:
        tb.log.error("  word 0x%04x expected 0x%08x, read 0x%08x", address, want, got)
    return wrong


def read_candidates(tb, base, count):
    records = []
    for n in range(count):
        record, words = Candidate.unpack(tb.dram.fetch(base + CAND_BYTES * n, CAND_BYTES))
        records.append(words)
    return records


def check_candidates(tb, expected):
    """Compare the records in DRAM with the model's list, word for word."""
    wrong = []
    for candidate in expected:
        seen = [int.from_bytes(tb.dram.fetch(candidate.address + 4 * i, 4), "little")
                for i in range(16)]
        if seen != candidate.words():
            wrong.append((candidate.number, candidate.words(), seen))
    tb.log.info("candidates: %d expected, %d wrong", len(expected), len(wrong))
    for number, want, got in wrong[:4]:
        tb.log.error("  record %d expected %s read %s", number, [hex(w) for w in want[:6]],
                     [hex(w) for w in got[:6]])
    return wrong


@dataclass
class Job:
    """One job as firmware posts it, with the model's expectation."""
    desc: packer.Descriptor
    image: object = None
    result: object = None
    index: int = 0
    event: EventEntry = None
    extra: dict = field(default_factory=dict)


class Runner:
    """Program a network, post jobs, and check every result against the model."""

    def __init__(self, tb, build, network=None, cand_thresh=0):
        self.tb = tb
        self.build = build
        self.network = network
        self.cand_thresh = cand_thresh
        self.frame = sqbmodel.FrameState()
        self.bank = {}

    async def restart(self):
        """Reprogram the registers after a soft reset, which clears them and closes the frame."""
        self.tb.jobs.producer = 0
        await self.tb.configure()
        await self.tb.regs.control(enable=1)
        self.frame = sqbmodel.FrameState()

    async def program(self, network=None):
        if network is not None:
            self.network = network
        await load_network(self.tb, self.network, self.build)

    def descriptor(self, width, height, frame=None, scale=0, frame_start=1, cand_base=CAND_BASE,
                   frame_base=FRAME_BASE, table_start=None, line_stride=None):
        table_start = self.network.base if table_start is None else table_start
        return packer.Descriptor(frame_base=frame_base, width=width, height=height,
                                 line_stride=line_stride or width, table_start=table_start,
                                 scale=scale, frame_start=frame_start, cand_base=cand_base)

    async def prepare(self, desc, image):
        """Place the job's input: luma in DRAM, or a map in the source bank."""
        first = self.network.layers[desc.table_start - self.network.base] \
            if 0 <= desc.table_start - self.network.base < len(self.network.layers) else None
        if image is None or first is None:
            return
        if first.opcode == packer.CONV_PLANE8:
            self.tb.dram.load(desc.frame_base, packer.place_frame(image, desc.line_stride))
        else:
            words = packer.place_map(image, first.src, first.k)
            await preload_map(self.tb, words)
            self.bank.update(words)

    def expect(self, desc, image, index, read_error=None):
        result = sqbmodel.run_job(self.build, self.network, desc, image, self.frame,
                                  cand_thresh=self.cand_thresh, index=index, read_error=read_error)
        return result

    async def submit(self, desc, image=None):
        await self.prepare(desc, image)
        index = self.tb.jobs.producer
        job = Job(desc, image, self.expect(desc, image, index), index)
        self.frame = job.result.frame
        await self.tb.jobs.post(desc)
        return job

    async def submit_abnormal(self, desc, image=None):
        """Post a job that the test will end early; the frame goes back to its start state."""
        await self.prepare(desc, image)
        index = self.tb.jobs.producer
        job = Job(desc, image, self.expect(desc, image, index), index)
        if desc.frame_start and not desc.fault():
            self.frame = sqbmodel.FrameState(open=True, count=0, trunc=False, base=desc.cand_base)
        await self.tb.jobs.post(desc)
        return job

    async def finish_abnormal(self, job, kind, timeout=2_000_000, **fields):
        """Wait for the job's event and compare it with the expected abnormal end."""
        (job.event,) = await self.tb.events.wait(1, timeout=timeout)
        want = expect_event(1 << 31, kind, job.index, **fields)
        assert job.event.raw & 0xBFFFFFFF == want, \
            f"event {job.event} (0x{job.event.raw:08x}), expected {EventEntry(want)}"
        return job.event

    async def finish(self, job, timeout=2_000_000, check_maps=True):
        """Wait for the job's event and check event, candidates and the final banks."""
        (job.event,) = await self.tb.events.wait(1, timeout=timeout)
        errors = []
        want = job.result.event
        allowed = [want] + list(job.result.other_events)
        if (job.event.raw & 0xBFFFFFFF) not in [a & 0xBFFFFFFF for a in allowed]:
            errors.append(f"event {job.event} (0x{job.event.raw:08x}), expected "
                          f"{EventEntry(want)} (0x{want:08x})")
        if check_candidates(self.tb, job.result.candidates):
            errors.append("candidate records differ")
        if check_maps and job.result.layers:
            image = job.result.bank_image(self.bank)
            final = {a: v for a, v in image.items()
                     if a in _last_maps(job.result)}
            if await check_map(self.tb, final, "final maps"):
                errors.append("maps differ")
            self.bank = image
        return errors


def _last_maps(result):
    """Addresses of the last map written to each bank."""
    latest = {}
    for run in result.layers:
        latest[run.layer.dst] = run.map
    addresses = set()
    for words in latest.values():
        addresses.update(words)
    return addresses


def layer_macs(run):
    """In-frame MACs of a binary layer: taps inside the input, times cin and cout."""
    layer = run.layer
    pad = (layer.k - 1) // 2
    taps = 0
    for oy in range(run.conv_h):
        iy = layer.s * oy - pad + np.arange(layer.k)
        rows = int(((iy >= 0) & (iy < run.in_h)).sum())
        for ox in range(run.conv_w):
            ix = layer.s * ox - pad + np.arange(layer.k)
            taps += rows * int(((ix >= 0) & (ix < run.in_w)).sum())
    return taps * layer.cin * layer.cout


def placed(words, bank):
    return {a: v for a, v in words.items() if (a >> layout.BANK_BIT) == bank}


async def run_jobs(tb, runner, jobs, timeout=2_000_000, check_maps=True):
    """Post each (descriptor, image) in turn, wait for its event and check it."""
    results = []
    failures = []
    for number, (desc, image) in enumerate(jobs):
        job = await runner.submit(desc, image)
        tb.log.info("job %d: %dx%d table %d, expecting %s", job.index, desc.width, desc.height,
                    desc.table_start, EventEntry(job.result.event))
        errors = await runner.finish(job, timeout=timeout, check_maps=check_maps)
        for text in errors:
            tb.log.error("job %d: %s", job.index, text)
            failures.append(f"job {number}: {text}")
        results.append(job)
    tb.check_axi()
    assert not tb.events.overwrites, "an event was written over a valid slot"
    assert not failures, "; ".join(failures)
    return results


def bits_for(rng, network, width, height):
    """Random binary input map for the first layer of a network."""
    return gen.random_bits(rng, network.layers[0].cin, height, width)


def group_address(build, network, position, group):
    """DRAM address of a channel group's weights."""
    layer = network.layers[position]
    rows = packer.weight_chunks(build, layer)
    return WT_BASE + packer.WT_UNIT * layer.wt + group * rows * build.lanes * build.vec_bits // 8
