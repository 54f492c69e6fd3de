# Firmware programming sequence

import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles, First, ReadOnly, RisingEdge  # noqa: E402

import sqbmodel  # noqa: E402
from sqbmodel import gen, packer  # noqa: E402
from sqbmodel.packer import CONV_PLANE8, Layer  # noqa: E402

from sqbtb import Testbench  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "sqb_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

# Memory map of the firmware image
JOB_RING = 0x0004_0000
EVENT_QUEUE = 0x0005_0000
EVENT_QUEUE_MOVED = 0x0005_1000
CANDIDATES = 0x0006_0000
WEIGHTS = 0x0080_0000
FRAMES = 0x0100_0000

RING_SLOTS = 8
QUEUE_SLOTS = 4
PYRAMID = ((48, 32), (40, 26), (33, 22))
CANDIDATES_WANTED = 12
SMALL_NET_ENTRY = 8

OKAY = 0
SLVERR = 2


class Header:
    """Constants and macros of the register header, evaluated in Python."""

    CASTS = re.compile(r"\((?:u?int(?:8|16|32)_t)\)")
    SUFFIX = re.compile(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b")

    def __init__(self, path):
        self.skipped = []
        text = path.read_text().replace("\\\n", " ")
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        namespace = {}
        for match in re.finditer(r"^#define[ \t]+(\w+)(\([^)]*\))?[ \t]*(.*)$", text, re.M):
            name, params, body = match.group(1), match.group(2), match.group(3).strip()
            if not body:
                continue

            # Leave out signed casts and conditionals, which Python cannot take as written
            if "?" in body or "int16_t" in body:
                self.skipped.append(name)
                continue

            # Turn the C expression into Python
            expression = self.SUFFIX.sub(r"\1", self.CASTS.sub("", body)).replace("/", "//")
            if params:
                namespace[name] = eval(f"lambda {params[1:-1]}: {expression}", namespace)
            else:
                namespace[name] = eval(expression, namespace)
        self.namespace = namespace

    def __getattr__(self, name):
        try:
            return self.__dict__["namespace"]["SQB_" + name]
        except KeyError:
            raise AttributeError(f"sw/sqb_regs.h has no SQB_{name}") from None

    def offset(self, register):
        return getattr(self, register)


class Firmware:
    """The block as firmware sees it: the register header, DRAM and the interrupt line."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.hw = Header(HEADER)
        self.tb = Testbench(dut, seed=seed)
        self.log = self.tb.log
        self.dram = self.tb.dram
        self.build = None
        self.job_producer = 0
        self.event_head = 0
        self.event_base = EVENT_QUEUE
        self.event_slots = QUEUE_SLOTS
        self.seen = []
        self.interrupts = 0

    # Register access

    async def read(self, register, expect=OKAY):
        value, resp = await self.tb.regs.read_raw(self.hw.offset(register))
        assert resp == expect, f"read of {register} answered {resp}, expected {expect}"
        return value

    async def write(self, register, value, expect=OKAY):
        resp = await self.tb.regs.write_raw(self.hw.offset(register), value)
        assert resp == expect, f"write of {register} answered {resp}, expected {expect}"

    async def read_at(self, address):
        value, resp = await self.tb.regs.read_raw(address)
        assert resp == OKAY, f"read at 0x{address:04x} answered {resp}"
        return value

    async def write_at(self, address, value):
        resp = await self.tb.regs.write_raw(address, value)
        assert resp == OKAY, f"write at 0x{address:04x} answered {resp}"

    async def control(self, *bits):
        value = 0
        for bit in bits:
            value |= getattr(self.hw, "CTRL_" + bit)
        await self.write("CTRL", value)

    async def status(self):
        value = await self.read("STATUS")
        names = ("BUSY", "HALTED", "EVQ_STOPPED", "EVQ_OVERFLOW", "FRAME_OPEN", "SOFT_RESET")
        return {name: int(bool(value & getattr(self.hw, "STATUS_" + name))) for name in names}

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Bring-up

    async def power_on(self, watchdog):
        self.tb.watchdog(watchdog)
        await self.tb.reset()
        assert await self.read("ID") == self.hw.ID_VALUE, "ID does not match the header"
        value = await self.read("BUILD")
        self.build = sqbmodel.Build(lanes=self.hw.BUILD_LANES(value),
                                    vec_bits=32 * self.hw.BUILD_VEC_WORDS(value),
                                    spad_depth=self.hw.BUILD_SPAD_DEPTH(value))
        self.log.info("fw: block 0x%08x, %s, header macros not evaluated: %s", self.hw.ID_VALUE,
                      self.build, ", ".join(self.hw.skipped))

    async def setup_queues(self, frame_thresh, timeout, retry=64, cand_thresh=0):
        self.tb.jobs.base, self.tb.jobs.size = JOB_RING, RING_SLOTS
        self.tb.events.base, self.tb.events.size = self.event_base, self.event_slots
        await self.write("JOB_BASE", JOB_RING)
        await self.write("JOB_SIZE", RING_SLOTS)
        self.job_producer = await self.read("JOB_PROD")
        self.clear_queue()
        await self.write("EVQ_BASE", self.event_base)
        await self.write("EVQ_SIZE", self.event_slots)
        self.event_head = await self.read("EVQ_PROD")
        await self.write("FRAME_THRESH", frame_thresh)
        await self.write("COAL_TIMEOUT", timeout)
        await self.write("RETRY", retry)
        await self.write("WT_BASE", WEIGHTS)
        await self.write("CAND_THRESH", cand_thresh & self.hw.CAND_THRESH_MASK)
        await self.write("INT_STATUS", self.hw.INT_ALL)
        await self.write("INT_ENABLE", self.hw.INT_ALL)

    def clear_queue(self):
        for slot in range(self.event_slots):
            self.dram.set_word(self.event_base + self.hw.EVT_SLOT(slot), 0)

    # Network

    def entry_words(self, layer):
        hw = self.hw
        return [hw.OPC_W0(layer.opcode, layer.k, layer.s, layer.pool, layer.cin, layer.cout,
                          layer.src, layer.dst),
                hw.OPC_W1(layer.wt, layer.thr), hw.OPC_W2(layer.cand, layer.last), hw.OPC_W3]

    def layer_weights(self, layer, signs):
        """Pack one layer's weights by the rules of the specification's Weights section."""
        lanes, vec_bits = self.build.lanes, self.build.vec_bits
        vec_words = vec_bits // 32
        signs = np.asarray(signs) > 0
        if layer.opcode == CONV_PLANE8:
            segment = np.zeros((layer.cout, 32), dtype=np.uint8)
            segment[:, :layer.k * layer.k] = signs.reshape(layer.cout, -1)
            rows = 1
            bits = np.tile(segment, (1, vec_words))
        else:
            per_pixel = layer.cin // 32
            rows = -(-layer.k * layer.k * per_pixel // vec_words)
            bits = np.zeros((layer.cout, rows * vec_bits), dtype=np.uint8)
            for dy in range(layer.k):
                for dx in range(layer.k):
                    for word in range(per_pixel):
                        flat = (dy * layer.k + dx) * per_pixel + word
                        taps = signs[:, 32 * word:32 * word + 32, dy, dx]
                        bits[:, 32 * flat:32 * flat + 32] = taps
        groups = -(-layer.cout // lanes)
        image = bytearray(groups * rows * lanes * vec_bits // 8)
        for channel in range(layer.cout):
            group, lane = divmod(channel, lanes)
            for row in range(rows):
                offset = ((group * rows + row) * lanes + lane) * vec_bits // 8
                chunk = np.packbits(bits[channel, row * vec_bits:(row + 1) * vec_bits],
                                    bitorder="little")
                image[offset:offset + vec_bits // 8] = chunk.tobytes()
        return bytes(image)

    async def load_network(self, network):
        hw = self.hw
        self.log.info("fw: writing %d opcode entries from entry %d", len(network.layers), network.base)
        for position, layer in enumerate(network.layers):
            index = network.base + position
            words = self.entry_words(layer)
            packed = sum(word << (32 * n) for n, word in enumerate(words))
            assert packed == packer.pack_entry(layer), \
                f"header packs entry {index} as 0x{packed:032x}, model as 0x{packer.pack_entry(layer):032x}"
            for word_index, word in enumerate(words):
                await self.write_at(hw.OPC_WORD(index, word_index), word)

            # Write thresholds or biases
            values, flips = packer.channel_thresholds(layer, network.thresholds[position])
            for channel, (value, flip) in enumerate(zip(values, flips)):
                entry = (int(value) & hw.THR_VALUE_MASK) | (hw.THR_FLIP if flip else 0)
                await self.write_at(hw.THR_ENTRY(layer.thr + channel), entry)

            # Place the weights
            blob = self.layer_weights(layer, network.weights[position])
            assert blob == packer.pack_layer_weights(self.build, layer, network.weights[position]), \
                f"weights of entry {index} differ between the specification and the model packer"
            self.dram.load(WEIGHTS + 32 * layer.wt, blob)
        last = network.layers[-1]
        self.log.info("fw: network loaded, weights end at 0x%08x",
                      WEIGHTS + 32 * last.wt + packer.weight_bytes(self.build, last))

    async def read_entry(self, index):
        words = [await self.read_at(self.hw.OPC_WORD(index, w)) for w in range(self.hw.OPC_WORDS)]
        return sum(word << (32 * n) for n, word in enumerate(words))

    # Job ring

    def descriptor(self, width, height, table_start, scale, frame_start, cand_base=CANDIDATES,
                   frame_base=FRAMES):
        return packer.Descriptor(frame_base=frame_base, width=width, height=height,
                                 line_stride=width, table_start=table_start, scale=scale,
                                 frame_start=frame_start, cand_base=cand_base)

    def place_descriptor(self, desc, slot):
        hw = self.hw
        words = [0] * hw.DESC_WORDS
        words[hw.DESC_WORD_FRAME_BASE] = desc.frame_base
        words[hw.DESC_WORD_DIMS] = hw.DESC_DIMS(desc.width, desc.height)
        words[hw.DESC_WORD_LINE_STRIDE] = desc.line_stride
        words[hw.DESC_WORD_CONTROL] = hw.DESC_CONTROL(desc.table_start, desc.scale, desc.frame_start)
        words[hw.DESC_WORD_CAND_BASE] = desc.cand_base
        raw = b"".join(word.to_bytes(4, "little") for word in words)
        assert raw == desc.pack(), "header and model pack the descriptor differently"
        self.dram.load(JOB_RING + hw.DESC_BYTES * slot, raw)

    async def post(self, *descs):
        """Write descriptors into the ring, then the producer index once."""
        slots = []
        for desc in descs:
            self.place_descriptor(desc, self.job_producer)
            slots.append(self.job_producer)
            self.job_producer = (self.job_producer + 1) % RING_SLOTS
        await self.write("JOB_PROD", self.job_producer)
        self.log.info("fw: posted slots %s, JOB_PROD %d", slots, self.job_producer)
        return slots

    # Event queue

    def take_events(self):
        """Return every valid entry from the head on and clear their valid bits."""
        taken = []
        while True:
            address = self.event_base + self.hw.EVT_SLOT(self.event_head)
            entry = self.dram.word(address)
            if not entry & self.hw.EVT_VALID:
                return taken
            wrap = bool(entry & self.hw.EVT_WRAP)
            assert wrap == (self.event_head == self.event_slots - 1), \
                f"slot {self.event_head} has wrap {int(wrap)}"
            self.dram.set_word(address, entry & ~self.hw.EVT_VALID)
            self.log.info("fw: slot %d %s", self.event_head, describe(self.hw, entry))
            self.event_head = (self.event_head + 1) % self.event_slots
            taken.append(entry)
            self.seen.append(entry)

    async def wait_irq(self, timeout):
        if str(self.dut.irq.value) != "1":
            await First(RisingEdge(self.dut.irq), ClockCycles(self.dut.clk, timeout))
        assert str(self.dut.irq.value) == "1", f"no interrupt within {timeout} cycles"

    async def service(self, timeout=200_000):
        """Take one interrupt: read and clear INT_STATUS first, then drain the queue."""
        await self.wait_irq(timeout)
        pending = await self.read("INT_STATUS")
        await self.write("INT_STATUS", pending)
        self.interrupts |= pending
        return pending, self.take_events()

    async def events(self, count, timeout=200_000):
        """Service interrupts until count events have been taken."""
        taken = []
        while len(taken) < count:
            _, entries = await self.service(timeout)
            taken += entries
        assert len(taken) == count, f"{len(taken)} events, expected {count}"
        return taken

    # Scratchpad

    async def debug_read(self, addresses):
        values = {}
        expected_next = None
        for address in sorted(addresses):
            if address != expected_next:
                await self.write("DBG_ADDR", address)
            values[address] = await self.read("DBG_DATA")
            expected_next = address + 1
        return values

    async def check_map(self, expected, label):
        seen = await self.debug_read(expected)
        wrong = [a for a in sorted(expected) if seen[a] != expected[a]]
        for address in wrong[:6]:
            self.log.error("%s: word 0x%04x reads 0x%08x, expected 0x%08x", label, address,
                           seen[address], expected[address])
        self.log.info("fw: %s, %d words, %d wrong", label, len(expected), len(wrong))
        return wrong

    def check_candidates(self, expected):
        wrong = []
        for candidate in expected:
            raw = self.dram.fetch(candidate.address, self.hw.CAND_BYTES)
            words = [int.from_bytes(raw[4 * i:4 * i + 4], "little") for i in range(self.hw.CAND_WORDS)]
            if words != candidate.words():
                wrong.append(candidate.number)
                self.log.error("record %d at 0x%08x reads %s", candidate.number, candidate.address,
                               [hex(w) for w in words[:6]])
        self.log.info("fw: %d candidate records, %d wrong", len(expected), len(wrong))
        return wrong

    def check_bus(self):
        assert not self.dram.violations, f"AXI violations: {self.dram.violations[:4]}"
        assert not self.tb.events.overwrites, "an event was written over a valid slot"


def describe(hw, entry):
    kind = hw.EVT_TYPE(entry)
    names = {hw.EVT_DONE: "done", hw.EVT_JOB_ERROR: "error", hw.EVT_ABORTED: "aborted",
             hw.EVT_REJECTED: "rejected"}
    text = f"{names[kind]} job {hw.EVT_INDEX(entry)}"
    if kind == hw.EVT_DONE:
        text += f" count {hw.EVT_COUNT(entry)} trunc {int(bool(entry & hw.EVT_TRUNC))}"
    elif kind == hw.EVT_JOB_ERROR:
        text += f" source {hw.EVT_SOURCE(entry)} resp {hw.EVT_RESP(entry)} fault {hw.EVT_FAULT(entry)}"
    elif kind == hw.EVT_REJECTED:
        text += f" entry {hw.EVT_ENTRY(entry)} reason {hw.EVT_REASON(entry)}"
    return text


def same_event(hw, seen, expected):
    """Compare everything but the wrap bit, which depends on the slot."""
    return (seen & ~hw.EVT_WRAP) == (expected & ~hw.EVT_WRAP)


def small_network(rng, build):
    """One plane layer at a spare table entry, for short jobs."""
    layers = [Layer(CONV_PLANE8, k=3, s=1, cout=32)]
    network = gen.chain(rng, build, layers, base=SMALL_NET_ENTRY, thr_start=1024, wt_start=0x4000)
    return network


class Session:
    """The reference detector on a small pyramid, with the model's expectations."""

    def __init__(self, fw, seed):
        self.fw = fw
        self.rng = np.random.default_rng(seed)
        self.network = None
        self.frame = sqbmodel.FrameState()
        self.cand_thresh = 0
        self.images = {}

    async def bring_up(self, frame_thresh=len(PYRAMID), timeout=0, watchdog=600_000):
        fw = self.fw
        await fw.power_on(watchdog)
        self.network = gen.reference_detector(self.rng, fw.build)
        for width, height in PYRAMID:
            assert gen.fits(fw.build, self.network, width, height), f"{width}x{height} does not fit"
            self.images[(width, height)] = gen.random_frame(self.rng, height, width)
        self.cand_thresh = self.choose_threshold()
        await fw.load_network(self.network)
        await fw.setup_queues(frame_thresh, timeout, cand_thresh=self.cand_thresh)
        await fw.control("ENABLE")

    async def load_small(self, size, base=FRAMES):
        """Load a small random network and a square random frame at base."""
        network = small_network(self.rng, self.fw.build)
        await self.fw.load_network(network)
        frame = gen.random_frame(self.rng, size, size)
        self.fw.dram.load(base, packer.place_frame(frame, size))
        return network, frame

    def choose_threshold(self):
        """Pick CAND_THRESH so that about a dozen cells of the pyramid become candidates."""
        scores = []
        for (width, height), image in self.images.items():
            desc = self.fw.descriptor(width, height, 0, 0, 1)
            result = sqbmodel.run_job(self.fw.build, self.network, desc, image)
            scores += result.scores[0].ravel().tolist()
        scores.sort(reverse=True)
        return int(scores[CANDIDATES_WANTED])

    def scale(self, number, frame_start, slot, cand_base=CANDIDATES):
        width, height = PYRAMID[number]
        desc = self.fw.descriptor(width, height, self.network.base, number, frame_start,
                                  cand_base=cand_base, frame_base=FRAMES + 0x10000 * number)
        image = self.images[(width, height)]
        self.fw.dram.load(desc.frame_base, packer.place_frame(image, desc.line_stride))
        result = sqbmodel.run_job(self.fw.build, self.network, desc, image, self.frame,
                                  cand_thresh=self.cand_thresh, index=slot)
        return desc, result

    def commit(self, result):
        self.frame = result.frame

    def restore(self, desc):
        """A job that ends early leaves the frame as its start found it."""
        if desc.frame_start:
            self.frame = sqbmodel.FrameState(open=True, count=0, trunc=False, base=desc.cand_base)

    def weight_group(self, position, group):
        layer = self.network.layers[position]
        rows = packer.weight_chunks(self.fw.build, layer)
        return WEIGHTS + 32 * layer.wt + group * rows * self.fw.build.lanes * self.fw.build.vec_bits // 8


def final_maps(result):
    """Words of the last map written to each bank by the job."""
    latest = {}
    for run in result.layers:
        latest[run.layer.dst] = run.map
    words = {}
    for bank_map in latest.values():
        words.update(bank_map)
    return words


async def wait_reads(fw, low, high, timeout=100_000):
    """Wait until the block requests a read in [low, high) from now on."""
    first = len(fw.dram.reads)
    for _ in range(timeout // 8):
        if any(low <= burst.address < high for burst in fw.dram.reads[first:]):
            return
        await fw.cycles(8)
    raise AssertionError(f"no read in 0x{low:08x}..0x{high:08x} within {timeout} cycles")


@cocotb.test()
async def reference_pyramid(dut):
    """Program the reference detector, post a three-scale pyramid and take its events."""
    fw = Firmware(dut, seed=71)
    session = Session(fw, seed=71)
    await session.bring_up()
    hw = fw.hw

    # Read back an entry and a threshold
    layer = session.network.layers[2]
    assert await fw.read_entry(2) == packer.pack_entry(layer), "opcode entry 2 reads back wrong"
    values, flips = packer.channel_thresholds(layer, session.network.thresholds[2])
    entry = await fw.read_at(hw.THR_ENTRY(layer.thr + 5))
    assert entry == (int(values[5]) & 0xFFFF) | (int(flips[5]) << 16), "threshold reads back wrong"

    # Post the scales one at a time
    expected = []
    for number in range(len(PYRAMID)):
        desc, result = session.scale(number, frame_start=int(number == 0), slot=fw.job_producer)
        session.commit(result)
        expected.append(result)
        await fw.post(desc)
        await fw.cycles(300)

    # Take the frame interrupt after three events
    pending, entries = await fw.service()
    assert pending & hw.INT_FRAME, f"INT_STATUS 0x{pending:x} has no FRAME"
    assert not pending & hw.INT_ERROR, f"INT_STATUS 0x{pending:x} has ERROR"
    assert len(entries) == len(PYRAMID), f"{len(entries)} events at the frame interrupt"
    for entry, result in zip(entries, expected):
        assert same_event(hw, entry, result.event), \
            f"{describe(hw, entry)}, expected {describe(hw, result.event)}"
    candidates = [c for result in expected for c in result.candidates]
    assert candidates, "the threshold left no candidate"
    assert not fw.check_candidates(candidates), "candidate records differ"

    # Stop the block before using the debug window
    await fw.control()
    while (await fw.status())["BUSY"]:
        await fw.cycles(16)
    assert not await fw.check_map(final_maps(expected[-1]), "last scale maps"), "maps differ"
    layers = await fw.read("PERF_LAYERS")
    assert layers == len(session.network.layers), f"PERF_LAYERS {layers}"
    for index in range(len(session.network.layers)):
        assert await fw.read_at(hw.PERF_LAYER(index)) > 0, f"PERF_LAYER({index}) is 0"
    assert await fw.read("JOB_CONS") == fw.job_producer
    assert await fw.read("EVQ_PROD") == fw.event_head

    # Run a second frame under the timeout
    await fw.write("COAL_TIMEOUT", 5_000)
    await fw.control("ENABLE")
    second = []
    for number in range(2):
        slot = (fw.job_producer + number) % RING_SLOTS
        second.append(session.scale(number, frame_start=int(number == 0), slot=slot,
                                    cand_base=CANDIDATES + 0x10000))
        session.commit(second[-1][1])
    await fw.post(*[desc for desc, _ in second])
    entries = await fw.events(2)
    for entry, (_, result) in zip(entries, second):
        assert same_event(hw, entry, result.event), \
            f"{describe(hw, entry)}, expected {describe(hw, result.event)}"
    records = [c for _, result in second for c in result.candidates]
    assert not fw.check_candidates(records), "second frame candidates differ"
    assert await fw.read("FRAME_COUNT") == len(PYRAMID), "the timeout did not reload FRAME_COUNT"
    fw.check_bus()


@cocotb.test()
async def weight_error_abort_next_job(dut):
    """SLVERR on a weight read halts the block, abort clears it and the next job runs."""
    fw = Firmware(dut, seed=72)
    session = Session(fw, seed=72)
    await session.bring_up(frame_thresh=1, timeout=0)
    hw = fw.hw

    # Fail one beat of layer 3's seventh channel group
    low = session.weight_group(2, 6)
    rule = fw.dram.inject(low, low + 16, SLVERR, count=1)
    desc, result = session.scale(0, frame_start=1, slot=fw.job_producer)
    session.restore(desc)
    failed_slot = (await fw.post(desc))[0]

    # Wait for the entry, which can follow the ERROR interrupt
    entries = await fw.events(1)
    assert rule.hits == 1, "the weight read never met the error"
    assert fw.interrupts & hw.INT_ERROR, f"INT_STATUS 0x{fw.interrupts:x} had no ERROR"
    want = sqbmodel.event_error(failed_slot, hw.SRC_WEIGHT_READ, resp=hw.RESP_SLVERR)
    assert same_event(hw, entries[0], want), f"{describe(hw, entries[0])}"
    status = await fw.status()
    assert status["HALTED"] and not status["BUSY"], f"status after the error {status}"
    assert status["FRAME_OPEN"], "an AXI error must leave the frame open"
    await fw.write("DBG_ADDR", hw.DBG_WORD_ADDR(hw.BANK_A, 0, 0))
    await fw.read("DBG_DATA")
    assert await fw.read("DBG_ADDR") == 1, "the debug window does not work while halted"

    # Post the next scale while halted
    desc, result = session.scale(1, frame_start=0, slot=fw.job_producer)
    session.commit(result)
    await fw.post(desc)
    await fw.cycles(3000)
    assert not fw.take_events(), "a job ran while the block was halted"
    assert await fw.read("JOB_CONS") == failed_slot + 1

    # Clear the halt with an abort
    fw.log.info("fw: writing ENABLE | ABORT to clear the halt")
    await fw.control("ENABLE", "ABORT")
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, result.event), \
        f"{describe(hw, entry)}, expected {describe(hw, result.event)}"
    assert not fw.check_candidates(result.candidates), "candidates after the halt differ"
    assert not (await fw.status())["HALTED"]

    # Abort a running job
    desc, result = session.scale(0, frame_start=1, slot=fw.job_producer)
    session.restore(desc)
    aborted_slot = (await fw.post(desc))[0]
    group = session.weight_group(2, 2)
    await wait_reads(fw, group, group + 64)
    await fw.control("ENABLE", "ABORT")
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, sqbmodel.event_aborted(aborted_slot)), f"{describe(hw, entry)}"
    desc, result = session.scale(2, frame_start=0, slot=fw.job_producer)
    session.commit(result)
    await fw.post(desc)
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, result.event), \
        f"{describe(hw, entry)}, expected {describe(hw, result.event)}"
    assert not fw.check_candidates(result.candidates), "candidates after the abort differ"
    fw.check_bus()


@cocotb.test()
async def event_write_error_restart(dut):
    """An event write error stops the writer, jobs go on, and a restart delivers every event."""
    fw = Firmware(dut, seed=73)
    session = Session(fw, seed=73)
    await session.bring_up(frame_thresh=1, timeout=0)
    hw = fw.hw
    net, frame = await session.load_small(6)

    # Fail the first event write
    rule = fw.dram.inject(fw.event_base, fw.event_base + 4 * QUEUE_SLOTS, SLVERR, reads=False,
                          writes=True, count=1)
    expected = []
    descs = []
    for number in range(3):
        desc = fw.descriptor(6, 6, SMALL_NET_ENTRY, number, 1)
        result = sqbmodel.run_job(fw.build, net, desc, frame, index=(fw.job_producer + number) % RING_SLOTS)
        descs.append(desc)
        expected.append(result.event)
    first_slot = fw.job_producer
    await fw.post(*descs)
    pending, entries = await fw.service()
    assert rule.hits == 1, "no event write met the error"
    assert pending & hw.INT_EVQ_FAULT, f"INT_STATUS 0x{pending:x} has no EVQ_FAULT"
    assert not entries, "an event reached the queue through the failed write"
    status = await fw.status()
    assert status["EVQ_STOPPED"], f"writer not stopped: {status}"
    last_error = await fw.read("LAST_ERROR")
    assert last_error & hw.LAST_ERROR_SET
    assert (last_error >> hw.LAST_ERROR_INDEX_SHIFT) & hw.LAST_ERROR_INDEX_MASK == first_slot
    assert (last_error >> hw.LAST_ERROR_CLIENT_SHIFT) & hw.LAST_ERROR_CLIENT_MASK == hw.CLIENT_EVENT
    assert (last_error >> hw.LAST_ERROR_RESP_SHIFT) & hw.LAST_ERROR_RESP_MASK == hw.RESP_SLVERR

    # Check that jobs keep running
    for _ in range(200):
        if await fw.read("JOB_CONS") == fw.job_producer:
            break
        await fw.cycles(64)
    assert await fw.read("JOB_CONS") == fw.job_producer, "jobs stopped with the writer"
    assert not fw.take_events()

    # Move, clear and restart the queue
    fw.log.info("fw: moving the queue and writing EVQ_RESTART")
    await fw.write("LAST_ERROR", 0)
    assert await fw.read("LAST_ERROR") == 0
    fw.event_base = EVENT_QUEUE_MOVED
    fw.tb.events.base = EVENT_QUEUE_MOVED
    fw.clear_queue()
    await fw.write("EVQ_BASE", fw.event_base)
    fw.event_head = 0
    await fw.control("ENABLE", "EVQ_RESTART")
    entries = await fw.events(3)
    for entry, want in zip(entries, expected):
        assert same_event(hw, entry, want), f"{describe(hw, entry)}, expected {describe(hw, want)}"
    assert not (await fw.status())["EVQ_STOPPED"]

    # Restart a running writer
    producer = await fw.read("EVQ_PROD")
    await fw.control("ENABLE", "EVQ_RESTART")
    assert await fw.read("EVQ_PROD") == producer, "EVQ_RESTART moved a running writer"
    desc = fw.descriptor(6, 6, SMALL_NET_ENTRY, 7, 1)
    want = sqbmodel.run_job(fw.build, net, desc, frame, index=fw.job_producer).event
    await fw.post(desc)
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, want), f"{describe(hw, entry)}"
    await fw.cycles(500)
    assert not fw.take_events(), "an event was written twice"
    fw.check_bus()


@cocotb.test()
async def requests_that_meet(dut):
    """Table writes, debug access and interrupt clearing while jobs run."""
    fw = Firmware(dut, seed=74)
    session = Session(fw, seed=74)
    await session.bring_up(frame_thresh=1, timeout=0)
    hw = fw.hw

    # Read the debug window while the job is accepted
    desc, result = session.scale(0, frame_start=1, slot=fw.job_producer)
    session.commit(result)
    await fw.write("DBG_ADDR", 0x0200)
    await fw.post(desc)
    answers = []
    for _ in range(40):
        answers.append((await fw.tb.regs.read_raw(hw.DBG_DATA))[1])
    okays = answers.count(OKAY)
    assert set(answers) <= {OKAY, SLVERR}, f"debug answers {answers}"
    assert answers == [OKAY] * okays + [SLVERR] * (len(answers) - okays), \
        f"an access succeeded after one was refused: {answers}"
    assert await fw.read("DBG_ADDR") == 0x0200 + okays, "DBG_ADDR does not count the answered reads"
    fw.log.info("fw: %d debug reads answered before the job was accepted", okays)

    # Wait for the job's third layer
    group = session.weight_group(2, 1)
    await wait_reads(fw, group, group + 64)
    assert (await fw.status())["BUSY"]

    # Access the debug window while busy
    await fw.write("DBG_ADDR", 0x0123)
    assert await fw.read("DBG_DATA", expect=SLVERR) == 0, "DBG_DATA with SLVERR must read 0"
    await fw.write("DBG_DATA", 0xDEADBEEF, expect=SLVERR)
    assert await fw.read("DBG_ADDR") == 0x0123, "a refused access moved DBG_ADDR"

    # Write unused table entries
    words = [0x12345678, 0x9ABCDEF0, 0x0F0F0F0F, 0xF0F0F0F0]
    for index, word in enumerate(words):
        await fw.write_at(hw.OPC_WORD(40, index), word)
    await fw.write_at(hw.THR_ENTRY(2000), hw.THR_FLIP | 0x8001)
    assert [await fw.read_at(hw.OPC_WORD(40, i)) for i in range(4)] == words
    assert await fw.read_at(hw.THR_ENTRY(2000)) == hw.THR_FLIP | 0x8001
    assert (await fw.status())["BUSY"], "the job ended before the table writes were checked"

    (entry,) = await fw.events(1)
    assert same_event(hw, entry, result.event), \
        f"{describe(hw, entry)}, expected {describe(hw, result.event)}"
    assert not fw.check_candidates(result.candidates)

    # Take many short events by interrupt only
    # A clear that loses a set in the same cycle leaves an event unannounced, so the wait times out.
    net, frame = await session.load_small(6)
    fw.event_slots = 16
    fw.event_base = EVENT_QUEUE_MOVED
    fw.tb.events.base, fw.tb.events.size = fw.event_base, fw.event_slots
    await fw.control()
    while (await fw.status())["BUSY"]:
        await fw.cycles(16)
    fw.clear_queue()
    producer = await fw.read("EVQ_PROD")
    assert producer == fw.event_head, f"EVQ_PROD {producer}, firmware head {fw.event_head}"
    await fw.write("EVQ_BASE", fw.event_base)
    await fw.write("EVQ_SIZE", fw.event_slots)
    assert await fw.read("EVQ_PROD") == producer, "moving the queue changed EVQ_PROD"
    await fw.control("ENABLE")
    taken = 0
    for burst in range(4):
        descs = []
        for _ in range(RING_SLOTS - 1):
            descs.append(fw.descriptor(6, 6, SMALL_NET_ENTRY if burst % 2 else 64, 0, 1))
        await fw.post(*descs)
        taken += len(await fw.events(len(descs), timeout=20_000))
    fw.log.info("fw: %d events taken through the interrupt", taken)
    fw.check_bus()


@cocotb.test()
async def abort_near_completion(dut):
    """Abort written around the end of a job gives one event per job and no hang."""
    fw = Firmware(dut, seed=75)
    session = Session(fw, seed=75)
    await session.bring_up(frame_thresh=1, timeout=0, watchdog=400_000)
    hw = fw.hw
    net, frame = await session.load_small(8)

    # Time one job from JOB_PROD to its event
    desc = fw.descriptor(8, 8, SMALL_NET_ENTRY, 0, 1)
    want = sqbmodel.run_job(fw.build, net, desc, frame, index=fw.job_producer).event
    start = fw.tb.cycle
    await fw.post(desc)
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, want), f"{describe(hw, entry)}"
    length = fw.tb.cycle - start
    fw.log.info("fw: one job takes about %d cycles", length)

    async def abort_after(delay):
        slot = fw.job_producer
        want = sqbmodel.run_job(fw.build, net, desc, frame, index=slot).event
        await fw.post(desc)
        await fw.cycles(delay)
        await fw.control("ENABLE", "ABORT")
        (entry,) = await fw.events(1, timeout=20_000)
        if hw.EVT_TYPE(entry) == hw.EVT_ABORTED:
            assert same_event(hw, entry, sqbmodel.event_aborted(slot)), f"{describe(hw, entry)}"
            kind = "aborted"
        else:
            assert same_event(hw, entry, want), f"delay {delay}: {describe(hw, entry)}"
            kind = "done"
        await fw.cycles(200)
        assert not fw.take_events(), f"delay {delay}: a second event for one job"
        status = await fw.status()
        assert not status["BUSY"] and not status["HALTED"], f"delay {delay}: {status}"
        assert await fw.read("JOB_CONS") == fw.job_producer
        return kind

    # Sweep coarsely, then cycle by cycle around the first completed job
    outcomes = {"done": 0, "aborted": 0}
    boundary = None
    for delay in range(length // 3, length, 8):
        kind = await abort_after(delay)
        outcomes[kind] += 1
        if kind == "done" and boundary is None:
            boundary = delay
    assert boundary is not None, "every abort found the job running"
    for delay in range(boundary - 16, boundary + 8):
        outcomes[await abort_after(delay)] += 1
    fw.log.info("fw: abort sweep outcomes %s", outcomes)
    assert outcomes["done"] and outcomes["aborted"], "the sweep missed the end of the job"
    fw.check_bus()


@cocotb.test()
async def soft_reset_with_reads_outstanding(dut):
    """Soft reset while weight reads are outstanding returns every register to reset."""
    fw = Firmware(dut, seed=76)
    session = Session(fw, seed=76)
    await session.bring_up(frame_thresh=1, timeout=0)
    hw = fw.hw

    desc, result = session.scale(0, frame_start=1, slot=fw.job_producer)
    await fw.post(desc)
    group = session.weight_group(2, 3)
    await wait_reads(fw, group, group + 64)
    assert fw.dram.read_if.pending, "no read outstanding at the soft reset"
    fw.log.info("fw: soft reset with %d reads outstanding", len(fw.dram.read_if.pending))
    await fw.write("CTRL", hw.CTRL_SOFT_RESET | hw.CTRL_ENABLE)

    # Wait out the pulse
    # The port holds its ready signals low during the pulse, so a STATUS read returns after it.
    for _ in range(2000):
        if not (await fw.status())["SOFT_RESET"]:
            break
    assert not (await fw.status())["SOFT_RESET"], "soft reset never finished"
    await fw.cycles(400)
    assert not fw.dram.read_if.pending, "reads left outstanding after the soft reset"
    reads = len(fw.dram.reads)
    await fw.cycles(400)
    assert len(fw.dram.reads) == reads, "the block read memory after the soft reset"
    assert not fw.take_events(), "the running job's event survived the soft reset"

    # Check registers and tables
    for register in ("CTRL", "STATUS", "INT_STATUS", "INT_ENABLE", "JOB_BASE", "JOB_SIZE",
                     "JOB_PROD", "JOB_CONS", "JOB_FETCH", "EVQ_BASE", "EVQ_SIZE", "EVQ_PROD",
                     "FRAME_THRESH", "FRAME_COUNT", "COAL_TIMEOUT", "RETRY", "WT_BASE",
                     "CAND_THRESH", "LAST_ERROR", "DBG_ADDR"):
        want = hw.RETRY_RESET if register == "RETRY" else 0
        assert await fw.read(register) == want, f"{register} is not {want} after the soft reset"
    assert await fw.read("ID") == hw.ID_VALUE
    assert int(dut.irq.value) == 0
    assert await fw.read_entry(3) == packer.pack_entry(session.network.layers[3])

    # Reprogram and run the job
    fw.event_base = EVENT_QUEUE
    await fw.setup_queues(1, 0, cand_thresh=session.cand_thresh)
    await fw.control("ENABLE")
    desc, result = session.scale(0, frame_start=1, slot=fw.job_producer)
    session.commit(result)
    await fw.post(desc)
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, result.event), \
        f"{describe(hw, entry)}, expected {describe(hw, result.event)}"
    assert not fw.check_candidates(result.candidates)
    fw.check_bus()


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value, and the header agrees with the specification."""
    fw = Firmware(dut, seed=77)
    await fw.power_on(50_000)
    hw = fw.hw
    documented = specification_registers()
    for name, (offset, reset, _) in documented.items():
        assert getattr(hw, name) == offset, f"{name} is 0x{offset:03x} in the specification, " \
            f"0x{getattr(hw, name):03x} in the header"
        if reset is None:
            continue
        value = await fw.read(name)
        assert value == reset, f"{name} reads 0x{value:08x} after reset, specification 0x{reset:08x}"
    fw.log.info("fw: %d registers checked against the specification", len(documented))

    # Compare the single-bit fields
    prefixes = {"CTRL": "CTRL_", "STATUS": "STATUS_", "INT_STATUS": "INT_"}
    checked = 0
    for register, prefix in prefixes.items():
        for bit, field in re.findall(r"\[(\d+)\] (\w+)", documented[register][2]):
            assert getattr(hw, prefix + field) == 1 << int(bit), f"{register}.{field} is not bit {bit}"
            checked += 1
    assert checked == 14, f"{checked} single-bit fields parsed"
    fields = documented["LAST_ERROR"][2]
    assert "[7:0] job index" in fields and hw.LAST_ERROR_INDEX_SHIFT == 0 and hw.LAST_ERROR_INDEX_MASK == 0xFF
    assert "[10:8] client" in fields and hw.LAST_ERROR_CLIENT_SHIFT == 8 and hw.LAST_ERROR_CLIENT_MASK == 7
    assert "[13:12] AXI response" in fields and hw.LAST_ERROR_RESP_SHIFT == 12
    assert "[31] set" in fields and hw.LAST_ERROR_SET == 1 << 31
    for index in (0, 31, 63):
        assert await fw.read_at(hw.PERF_LAYER(index)) == 0


def specification_registers():
    """Offset, reset value and field text of every named register in the register map."""
    text = SPEC.read_text()
    table = text.split("Register map", 1)[1].split("``BUILD`` reads", 1)[0]
    registers = {}
    pattern = re.compile(r"\* - (0x[0-9A-F]+)\n\s+- ``(\w+)``\n\s+- (\w+)\n\s+- (\S+)\n\s+- (.*?)(?=\n\s+\* - |\n\n)",
                         re.S)
    for offset, name, _, reset, fields in pattern.findall(table):
        value = int(reset, 0) if reset.startswith("0") else None
        registers[name] = (int(offset, 16), value, " ".join(fields.split()))
    assert len(registers) >= 30, f"only {len(registers)} registers parsed from the specification"
    return registers


@cocotb.test()
async def enable_and_stopped_writer(dut):
    """Jobs wait for ENABLE, and a stopped writer holds eight events without losing one."""
    fw = Firmware(dut, seed=78)
    await fw.power_on(300_000)
    hw = fw.hw
    fw.event_slots = 16
    await fw.setup_queues(frame_thresh=1, timeout=0)
    bad = fw.descriptor(8, 8, 64, 0, 1)

    # Post while disabled
    await fw.post(bad, bad)
    await fw.cycles(1000)
    ring_reads = [b for b in fw.dram.reads if JOB_RING <= b.address < JOB_RING + 32 * RING_SLOTS]
    assert not ring_reads, "a descriptor was read while ENABLE was clear"
    assert await fw.read("JOB_FETCH") == 0
    await fw.control("ENABLE")
    entries = await fw.events(2)
    for entry in entries:
        assert hw.EVT_TYPE(entry) == hw.EVT_JOB_ERROR and hw.EVT_FAULT(entry) == hw.FAULT_TABLE_START, \
            describe(hw, entry)

    # Stop the writer on a slot read error
    rule = fw.dram.inject(fw.event_base, fw.event_base + 4 * fw.event_slots, SLVERR, count=1)
    first = fw.job_producer
    await fw.post(*[bad] * (RING_SLOTS - 1))
    for _ in range(100):
        if await fw.read("JOB_CONS") == fw.job_producer:
            break
        await fw.cycles(100)
    status = await fw.status()
    assert rule.hits == 1 and status["EVQ_STOPPED"], f"writer not stopped: {status}"
    assert await fw.read("JOB_CONS") == fw.job_producer, "jobs stopped before the queue was full"

    # Fill the queue of eight
    await fw.post(*[bad] * (RING_SLOTS - 1))
    await fw.cycles(3000)
    consumed = RING_SLOTS - 1 + (await fw.read("JOB_CONS") - (first + RING_SLOTS - 1)) % RING_SLOTS
    fw.log.info("fw: %d jobs handed over while the writer is stopped", consumed)
    assert consumed == 8, f"{consumed} jobs ran with a queue of eight"
    assert not fw.take_events()

    # Restart and take every event
    fw.clear_queue()
    fw.event_head = 0
    await fw.control("ENABLE", "EVQ_RESTART")
    entries = await fw.events(2 * (RING_SLOTS - 1))
    indices = [hw.EVT_INDEX(entry) for entry in entries]
    want = [(first + n) % RING_SLOTS for n in range(2 * (RING_SLOTS - 1))]
    assert indices == want, f"event order {indices}, expected {want}"
    await fw.cycles(500)
    assert not fw.take_events(), "an event was written twice"
    assert await fw.read("JOB_CONS") == fw.job_producer
    fw.check_bus()


@cocotb.test()
async def soft_reset_drops_waiting_events(dut):
    """Soft reset with the writer stopped clears its status and drops the events it held."""
    fw = Firmware(dut, seed=79)
    await fw.power_on(200_000)
    hw = fw.hw
    fw.event_slots = 16
    await fw.setup_queues(frame_thresh=1, timeout=0)
    await fw.control("ENABLE")
    bad = fw.descriptor(8, 8, 64, 0, 1)

    # Stop the writer with three events held
    rule = fw.dram.inject(fw.event_base, fw.event_base + 4 * fw.event_slots, SLVERR, count=1)
    await fw.post(bad, bad, bad)
    for _ in range(100):
        if await fw.read("JOB_CONS") == fw.job_producer:
            break
        await fw.cycles(100)
    status = await fw.status()
    assert rule.hits == 1 and status["EVQ_STOPPED"], f"writer not stopped: {status}"
    assert await fw.read("LAST_ERROR") & hw.LAST_ERROR_SET

    # Soft reset and wait out the pulse
    await fw.write("CTRL", hw.CTRL_SOFT_RESET)
    for _ in range(2000):
        if not (await fw.status())["SOFT_RESET"]:
            break
    for register in ("STATUS", "INT_STATUS", "LAST_ERROR", "EVQ_PROD", "JOB_CONS", "JOB_FETCH"):
        assert await fw.read(register) == 0, f"{register} is not 0 after the soft reset"
    assert int(dut.irq.value) == 0
    writes = len(fw.dram.writes)

    # Reprogram and check that only the new event arrives
    fw.job_producer = 0
    await fw.setup_queues(frame_thresh=1, timeout=0)
    await fw.control("ENABLE")
    await fw.post(bad)
    (entry,) = await fw.events(1)
    assert hw.EVT_INDEX(entry) == 0 and hw.EVT_FAULT(entry) == hw.FAULT_TABLE_START, describe(hw, entry)
    await fw.cycles(2000)
    assert not fw.take_events(), "an event from before the soft reset was written"
    later = [(hex(b.address), b.beats) for b in fw.dram.writes[writes:]]
    assert later == [(hex(fw.event_base), 1)], f"writes after the soft reset: {later}"
    fw.check_bus()


@cocotb.test()
async def coalescing_timeout_change(dut):
    """A new COAL_TIMEOUT written before FRAME_THRESH applies from the next event."""
    fw = Firmware(dut, seed=80)
    await fw.power_on(200_000)
    hw = fw.hw
    fw.event_slots = 16
    await fw.setup_queues(frame_thresh=3, timeout=50_000)
    await fw.write("INT_ENABLE", hw.INT_FRAME)
    await fw.control("ENABLE")
    bad = fw.descriptor(8, 8, 64, 0, 1)

    # Start the timer with one event
    await fw.post(bad)
    for _ in range(200):
        if fw.take_events():
            break
        await fw.cycles(16)
    assert len(fw.seen) == 1, "the first event never arrived"
    await fw.cycles(1000)

    # Shorten the timeout, then stop the timer
    await fw.write("COAL_TIMEOUT", 2_000)
    await fw.write("FRAME_THRESH", 3)
    assert await fw.read("FRAME_COUNT") == 3
    await fw.cycles(6_000)
    assert not await fw.read("INT_STATUS") & hw.INT_FRAME, "the stopped timer raised FRAME"

    # Time the next event's timeout from its write response
    writes = len(fw.dram.writes)
    await fw.post(bad)
    await fw.wait_irq(20_000)
    fired = fw.dram.cycle
    event_writes = [b for b in fw.dram.writes[writes:] if b.address == fw.event_base]
    assert len(event_writes) == 1, f"{len(event_writes)} event writes"
    delay = fired - event_writes[0].cycle
    fw.log.info("fw: FRAME raised %d cycles after the event's write response", delay)
    assert 2_000 - 2 <= delay <= 2_000 + 24, f"FRAME raised {delay} cycles after the event"
    assert await fw.read("INT_STATUS") & hw.INT_FRAME
    assert await fw.read("FRAME_COUNT") == 3, "the timeout did not reload FRAME_COUNT"
    fw.check_bus()


@cocotb.test()
async def disable_with_descriptor_fetched(dut):
    """Clearing ENABLE lets the running job finish and holds the fetched one until ENABLE."""
    fw = Firmware(dut, seed=81)
    session = Session(fw, seed=81)
    await session.bring_up(frame_thresh=1, timeout=0)
    hw = fw.hw
    net, frame = await session.load_small(6, base=FRAMES + 0x80000)

    # Post a long job and a short one together
    long_desc, long_result = session.scale(0, frame_start=1, slot=fw.job_producer)
    session.commit(long_result)
    short_desc = fw.descriptor(6, 6, SMALL_NET_ENTRY, 9, 1, frame_base=FRAMES + 0x80000)
    short_want = sqbmodel.run_job(fw.build, net, short_desc, frame, index=fw.job_producer + 1).event
    await fw.post(long_desc, short_desc)
    for _ in range(200):
        if await fw.read("JOB_FETCH") == 2:
            break
        await fw.cycles(32)
    assert await fw.read("JOB_FETCH") == 2, "the second descriptor was not prefetched"

    # Disable while the first job runs
    await fw.control()
    assert (await fw.status())["BUSY"], "the first job ended before ENABLE was cleared"
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, long_result.event), \
        f"{describe(hw, entry)}, expected {describe(hw, long_result.event)}"
    await fw.cycles(3000)
    assert not fw.take_events(), "a job started while ENABLE was clear"
    assert not (await fw.status())["BUSY"]
    assert await fw.read("JOB_CONS") == 1

    # Enable again
    await fw.control("ENABLE")
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, short_want), f"{describe(hw, entry)}, expected {describe(hw, short_want)}"
    assert await fw.read("JOB_CONS") == 2
    fw.check_bus()


@cocotb.test()
async def soft_reset_while_halted(dut):
    """Soft reset clears a halt and closes the frame, and the debug window works while halted."""
    fw = Firmware(dut, seed=82)
    session = Session(fw, seed=82)
    await session.bring_up(frame_thresh=1, timeout=0)
    hw = fw.hw

    # Halt on a weight read error
    low = session.weight_group(1, 1)
    fw.dram.inject(low, low + 16, SLVERR, count=1)
    desc, _ = session.scale(1, frame_start=1, slot=fw.job_producer)
    await fw.post(desc)
    (entry,) = await fw.events(1)
    assert hw.EVT_TYPE(entry) == hw.EVT_JOB_ERROR and hw.EVT_SOURCE(entry) == hw.SRC_WEIGHT_READ, \
        describe(hw, entry)
    status = await fw.status()
    assert status["HALTED"] and status["FRAME_OPEN"], f"status after the error {status}"

    # Write and read a word through the debug window
    address = hw.DBG_WORD_ADDR(hw.BANK_B, 100, 3)
    await fw.write("DBG_ADDR", address)
    await fw.write("DBG_DATA", 0xC0FFEE11)
    await fw.write("DBG_ADDR", address)
    assert await fw.read("DBG_DATA") == 0xC0FFEE11, "debug write while halted did not stick"

    # Soft reset
    await fw.write("CTRL", hw.CTRL_SOFT_RESET)
    for _ in range(2000):
        if not (await fw.status())["SOFT_RESET"]:
            break
    assert await fw.read("STATUS") == 0, "STATUS is not 0 after the soft reset"

    # A job without frame_start now finds the frame closed
    fw.job_producer = 0
    await fw.setup_queues(frame_thresh=1, timeout=0)
    await fw.control("ENABLE")
    desc, _ = session.scale(2, frame_start=0, slot=0)
    await fw.post(desc)
    (entry,) = await fw.events(1)
    want = sqbmodel.event_error(0, hw.SRC_FRAME_CLOSED)
    assert same_event(hw, entry, want), f"{describe(hw, entry)}, expected {describe(hw, want)}"
    assert not (await fw.status())["HALTED"]
    fw.check_bus()


@cocotb.test()
async def abort_with_writer_stopped(dut):
    """Abort completes while the event writer is stopped, and its event follows the restart."""
    fw = Firmware(dut, seed=83)
    session = Session(fw, seed=83)
    fw.event_slots = 16
    await session.bring_up(frame_thresh=1, timeout=0)
    hw = fw.hw
    bad = fw.descriptor(8, 8, 64, 0, 1)

    # Stop the writer on a slot read error
    rule = fw.dram.inject(fw.event_base, fw.event_base + 4 * fw.event_slots, SLVERR, count=1)
    await fw.post(bad)
    for _ in range(100):
        if (await fw.status())["EVQ_STOPPED"]:
            break
        await fw.cycles(64)
    assert rule.hits == 1 and (await fw.status())["EVQ_STOPPED"], "writer not stopped"

    # Abort a long job
    desc, _ = session.scale(0, frame_start=1, slot=fw.job_producer)
    aborted_slot = (await fw.post(desc))[0]
    group = session.weight_group(2, 1)
    await wait_reads(fw, group, group + 64)
    await fw.control("ENABLE", "ABORT")
    for _ in range(200):
        if await fw.read("JOB_CONS") == fw.job_producer:
            break
        await fw.cycles(64)
    assert await fw.read("JOB_CONS") == fw.job_producer, "the aborted job was not handed over"
    assert not (await fw.status())["BUSY"]

    # Restart and take both events
    fw.clear_queue()
    fw.event_head = 0
    await fw.control("ENABLE", "EVQ_RESTART")
    entries = await fw.events(2)
    assert hw.EVT_TYPE(entries[0]) == hw.EVT_JOB_ERROR, describe(hw, entries[0])
    assert same_event(hw, entries[1], sqbmodel.event_aborted(aborted_slot)), describe(hw, entries[1])

    # Run the next job
    desc, result = session.scale(2, frame_start=1, slot=fw.job_producer)
    session.commit(result)
    await fw.post(desc)
    (entry,) = await fw.events(1)
    assert same_event(hw, entry, result.event), \
        f"{describe(hw, entry)}, expected {describe(hw, result.event)}"
    assert not fw.check_candidates(result.candidates)
    fw.check_bus()


class Handshakes:
    """Cycle numbers of event write responses, register writes and irq edges."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.responses = []
        self.addresses = []
        self.data = []
        self.irq_edges = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        last_irq = "0"
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if str(dut.m_axi_bvalid.value) == "1" and str(dut.m_axi_bready.value) == "1":
                self.responses.append(self.cycle)
            if str(dut.s_axil_awvalid.value) == "1" and str(dut.s_axil_awready.value) == "1":
                self.addresses.append(self.cycle)
            if str(dut.s_axil_wvalid.value) == "1" and str(dut.s_axil_wready.value) == "1":
                self.data.append(self.cycle)
            irq = str(dut.irq.value)
            if irq != last_irq:
                self.irq_edges.append((self.cycle, irq))
                last_irq = irq

    async def wait_until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)


@cocotb.test()
async def interrupt_clear_meets_set(dut):
    """A W1C write of FRAME in the cycle in which an event sets FRAME leaves it set."""
    fw = Firmware(dut, seed=84)
    await fw.power_on(400_000)
    hw = fw.hw
    fw.event_slots = 16
    await fw.setup_queues(frame_thresh=1, timeout=0)
    await fw.write("INT_ENABLE", hw.INT_FRAME)
    await fw.control("ENABLE")
    watch = Handshakes(dut)
    hold = {"on": False}

    def held():
        while True:
            yield hold["on"]

    fw.dram.write_if.b_channel.set_pause_generator(held())
    bad = fw.descriptor(8, 8, 64, 0, 1)

    async def trial(clear_at=None, release_at=None):
        """Hold an event's write response, then release it and clear FRAME at chosen offsets."""
        await fw.write("INT_STATUS", hw.INT_FRAME)
        fw.take_events()
        hold["on"] = True
        writes = len(fw.dram.writes)
        await fw.post(bad)
        for _ in range(4000):
            if len(fw.dram.writes) > writes:
                break
            await fw.cycles(1)
        assert len(fw.dram.writes) > writes, "no event write"
        await fw.cycles(8)
        start = watch.cycle
        first_response = len(watch.responses)
        first_data = len(watch.data)
        steps = sorted([(release_at, "release"), (clear_at, "clear")],
                       key=lambda step: -1 if step[0] is None else step[0])
        clearing = None
        for offset, kind in steps:
            if offset is None:
                continue
            await watch.wait_until(start + offset)
            if kind == "release":
                hold["on"] = False
            else:
                clearing = cocotb.start_soon(fw.write("INT_STATUS", hw.INT_FRAME))
        if release_at is None:
            hold["on"] = False
        if clearing is not None:
            await clearing
        await fw.cycles(40)
        response = watch.responses[first_response]
        written = None
        if clear_at is not None:
            written = max(watch.addresses[-1], watch.data[first_data])
        frame = bool(await fw.read("INT_STATUS") & hw.INT_FRAME)
        fw.take_events()
        return response, written, frame

    # Time irq against the write response and against a clear
    response, _, frame = await trial(release_at=4)
    rise = [c for c, v in watch.irq_edges if v == "1" and c >= response][0]
    set_latency = rise - response
    assert frame
    clear_start = watch.cycle
    await fw.write("INT_STATUS", hw.INT_FRAME)
    written = max(c for c in watch.addresses + watch.data if c > clear_start)
    fall = [c for c, v in watch.irq_edges if v == "0" and c >= written][0]
    clear_latency = fall - written
    same = set_latency - clear_latency
    fw.log.info("fw: irq rises %d cycles after the response, falls %d after the write, "
                "so they meet when the write lands %d cycles after the response",
                set_latency, clear_latency, same)

    # Time the write and the release from a trial with both
    response, written, _ = await trial(clear_at=30, release_at=4)
    offset = (written - response) - (30 - 4)

    # Sweep the clear across the response
    results = []
    for gap in range(same - 3, same + 4):
        clear_at = 30
        release_at = clear_at + offset - gap
        if release_at < 1:
            clear_at += 1 - release_at
            release_at = 1
        response, written, frame = await trial(clear_at=clear_at, release_at=release_at)
        results.append((written - response, frame))
        fw.log.info("fw: clear lands %d cycles after the response, FRAME %d",
                    written - response, frame)
    assert any(gap == same for gap, _ in results), f"no trial hit the same cycle: {results}"
    for gap, frame in results:
        assert frame == (gap <= same), \
            f"clear {gap} cycles after the response left FRAME {int(frame)} (same cycle at {same})"
    fw.check_bus()


@cocotb.test()
async def producer_write_sweep(dut):
    """A JOB_PROD write at every offset from the previous post reads each descriptor once."""
    fw = Firmware(dut, seed=85)
    session = Session(fw, seed=85)
    fw.event_slots = 16
    await session.bring_up(frame_thresh=1, timeout=0, watchdog=400_000)
    hw = fw.hw
    net, frame = await session.load_small(4)
    bad = fw.descriptor(8, 8, 64, 0, 1)
    good = fw.descriptor(4, 4, SMALL_NET_ENTRY, 3, 1)

    # Post two jobs a few cycles apart
    for gap in range(0, 48):
        reads = len(fw.dram.reads)
        first = fw.job_producer
        want = sqbmodel.run_job(fw.build, net, good, frame, index=(first + 1) % RING_SLOTS).event
        await fw.post(bad)
        await fw.cycles(gap)
        await fw.post(good)
        entries = await fw.events(2, timeout=20_000)
        assert hw.EVT_INDEX(entries[0]) == first and hw.EVT_TYPE(entries[0]) == hw.EVT_JOB_ERROR, \
            f"gap {gap}: {describe(hw, entries[0])}"
        assert same_event(hw, entries[1], want), f"gap {gap}: {describe(hw, entries[1])}"

        # Check each descriptor was read once
        ring = [b.address for b in fw.dram.reads[reads:]
                if JOB_RING <= b.address < JOB_RING + hw.DESC_BYTES * RING_SLOTS]
        slots = sorted((address - JOB_RING) // hw.DESC_BYTES for address in ring)
        assert slots == sorted([first, (first + 1) % RING_SLOTS]), f"gap {gap}: descriptor reads {slots}"
    await fw.cycles(500)
    assert not fw.take_events()
    assert await fw.read("JOB_CONS") == fw.job_producer
    fw.log.info("fw: 48 post gaps, every descriptor read once")
    fw.check_bus()


@cocotb.test()
async def overflow_raised_on_every_retry(dut):
    """Each slot read that finds the queue full raises EVQ_OVERFLOW again after a clear."""
    fw = Firmware(dut, seed=86)
    await fw.power_on(200_000)
    hw = fw.hw
    fw.event_slots = 2
    await fw.setup_queues(frame_thresh=0, timeout=0, retry=100)
    await fw.write("INT_ENABLE", hw.INT_EVQ_OVERFLOW)
    await fw.control("ENABLE")
    bad = fw.descriptor(8, 8, 64, 0, 1)

    # Fill both slots and leave a third event waiting
    await fw.post(bad, bad, bad)
    await fw.wait_irq(20_000)
    assert (await fw.status())["EVQ_OVERFLOW"]
    slot_reads = len(fw.dram.reads_in(fw.event_base, fw.event_base + 16))

    # Clear the bit and let the writer retry
    await fw.write("INT_STATUS", hw.INT_EVQ_OVERFLOW)
    await fw.cycles(800)
    retries = len(fw.dram.reads_in(fw.event_base, fw.event_base + 16)) - slot_reads
    fw.log.info("fw: %d slot reads in 800 cycles with RETRY 100", retries)
    assert retries >= 2, "the writer stopped retrying"
    assert await fw.read("INT_STATUS") & hw.INT_EVQ_OVERFLOW, "a retry on a full queue did not raise EVQ_OVERFLOW"

    # Free the slots and take every event
    entries = fw.take_events()
    for _ in range(200):
        entries += fw.take_events()
        if len(entries) == 3:
            break
        await fw.cycles(32)
    assert [hw.EVT_INDEX(e) for e in entries] == [0, 1, 2], [describe(hw, e) for e in entries]
    await fw.cycles(300)
    assert not (await fw.status())["EVQ_OVERFLOW"], "EVQ_OVERFLOW stayed set with room in the queue"
    fw.check_bus()
