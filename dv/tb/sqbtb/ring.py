# Job ring, event queue and candidate records in DRAM

from dataclasses import dataclass

from .regs import CAND_BYTES, DESC_BYTES, EventType


@dataclass
class Descriptor:
    frame_base: int = 0
    width: int = 1
    height: int = 1
    line_stride: int = 0
    table_start: int = 0
    scale: int = 0
    frame_start: int = 1
    cand_base: int = 0

    def pack(self):
        words = [
            self.frame_base,
            (self.width & 0xFFFF) | (self.height & 0xFFFF) << 16,
            self.line_stride,
            (self.table_start & 0xFF) | (self.scale & 0xFF) << 8 | (self.frame_start & 1) << 16,
            self.cand_base,
            0,
            0,
            0,
        ]
        return b"".join((w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)


@dataclass
class EventEntry:
    raw: int

    @property
    def valid(self):
        return self.raw >> 31 & 1

    @property
    def wrap(self):
        return self.raw >> 30 & 1

    @property
    def type(self):
        return EventType(self.raw >> 28 & 3)

    @property
    def index(self):
        return self.raw >> 20 & 0xFF

    @property
    def payload(self):
        return self.raw & 0xFFFFF

    @property
    def count(self):
        return self.raw & 0x7FF

    @property
    def truncated(self):
        return self.raw >> 11 & 1

    @property
    def source(self):
        return self.raw & 0xF

    @property
    def resp(self):
        return self.raw >> 4 & 3

    @property
    def fault(self):
        return self.raw >> 8 & 0xF

    @property
    def entry(self):
        return self.raw & 0x3F

    @property
    def reason(self):
        return self.raw >> 8 & 0x1F

    def __str__(self):
        text = f"event {self.type.name} job {self.index} valid {self.valid} wrap {self.wrap}"
        if self.type == EventType.DONE:
            text += f" count {self.count} trunc {self.truncated}"
        elif self.type == EventType.JOB_ERROR:
            text += f" source {self.source} resp {self.resp} fault {self.fault}"
        elif self.type == EventType.REJECTED:
            text += f" entry {self.entry} reason {self.reason}"
        return text


def expect_event(raw, kind, index, **fields):
    """Build an expected entry from its fields, for comparison with what the block wrote."""
    payload = 0
    if kind == EventType.DONE:
        payload = fields.get("count", 0) | fields.get("trunc", 0) << 11
    elif kind == EventType.JOB_ERROR:
        payload = fields.get("source", 0) | fields.get("resp", 0) << 4 | fields.get("fault", 0) << 8
    elif kind == EventType.REJECTED:
        payload = fields.get("entry", 0) | fields.get("reason", 0) << 8
    return raw & 0xC0000000 | int(kind) << 28 | (index & 0xFF) << 20 | payload


@dataclass
class Candidate:
    x: int
    y: int
    scale: int
    cout: int
    scores: list

    @classmethod
    def unpack(cls, raw):
        words = [int.from_bytes(raw[4 * i:4 * i + 4], "little") for i in range(16)]
        scores = []
        for i in range(8):
            for half in (0, 16):
                value = words[2 + i] >> half & 0xFFFF
                scores.append(value - 0x10000 if value & 0x8000 else value)
        cout = words[1] >> 8 & 0xFF
        return cls(words[0] & 0xFFFF, words[0] >> 16, words[1] & 0xFF, cout, scores[:max(cout, 0)]), words


class JobRing:
    """Firmware view of the job ring: descriptors written to DRAM, then the producer index."""

    def __init__(self, tb, base, size):
        self.tb = tb
        self.base = base
        self.size = size
        self.producer = 0

    async def setup(self):
        await self.tb.regs.write("JOB_BASE", self.base)
        await self.tb.regs.write("JOB_SIZE", self.size)
        self.producer = await self.tb.regs.read("JOB_PROD")

    def slot_address(self, index):
        return self.base + DESC_BYTES * index

    def place(self, descriptor, index=None):
        index = self.producer if index is None else index
        self.tb.dram.load(self.slot_address(index), descriptor.pack())
        return index

    async def post(self, *descriptors):
        indices = []
        for descriptor in descriptors:
            indices.append(self.place(descriptor))
            self.producer = (self.producer + 1) % self.size
        await self.tb.regs.write("JOB_PROD", self.producer)
        return indices


class EventQueue:
    """Firmware view of the event queue: poll the slot at the read index, then clear valid."""

    def __init__(self, tb, base, size):
        self.tb = tb
        self.base = base
        self.size = size
        self.head = 0
        self.seen = []
        self.overwrites = []
        self.written = []
        tb.dram.write_watchers.append(self._watch)

    def _watch(self, burst):
        """Record every event write and flag one that lands on a valid slot."""
        if not self.base <= burst.address < self.base + 4 * self.size:
            return
        for beat in range(burst.beats):
            for lane in range(4):
                if burst.strobes[beat] >> (4 * lane) & 0xF == 0:
                    continue
                address = burst.address + 16 * beat + 4 * lane
                slot = (address - self.base) // 4
                new = burst.data[beat] >> (32 * lane) & 0xFFFFFFFF
                old = self.tb.dram.word(address)
                self.written.append((slot, new, burst.resp))
                if burst.resp == 0 and old >> 31 & 1:
                    self.overwrites.append((slot, old, new))
                    self.tb.log.error("event 0x%08x written over valid slot %d (0x%08x)", new, slot, old)

    async def setup(self, clear=True):
        if clear:
            for slot in range(self.size):
                self.tb.dram.set_word(self.slot_address(slot), 0)
        await self.tb.regs.write("EVQ_BASE", self.base)
        await self.tb.regs.write("EVQ_SIZE", self.size)
        self.head = 0

    def slot_address(self, slot):
        return self.base + 4 * slot

    def peek(self, slot=None):
        return EventEntry(self.tb.dram.word(self.slot_address(self.head if slot is None else slot)))

    def take(self):
        """Return the entry at the head if valid, clearing its valid bit, else None."""
        entry = self.peek()
        if not entry.valid:
            return None
        self.tb.dram.set_word(self.slot_address(self.head), entry.raw & 0x7FFFFFFF)
        self.head = (self.head + 1) % self.size
        self.seen.append(entry)
        self.tb.log.info("fw: %s", entry)
        return entry

    async def wait(self, count=1, timeout=200000):
        """Wait for count new entries and return them in order."""
        entries = []
        waited = 0
        while len(entries) < count:
            entry = self.take()
            if entry is None:
                if waited >= timeout:
                    raise AssertionError(f"only {len(entries)} of {count} events within {timeout} cycles")
                await self.tb.cycles(16)
                waited += 16
                if waited % 20000 == 0:
                    self.tb.log.info("waiting for an event: cycle %d, %d reads and %d writes so far",
                                     self.tb.cycle, len(self.tb.dram.reads), len(self.tb.dram.writes))
                continue
            entries.append(entry)
        return entries


def candidate_address(base, n):
    return base + CAND_BYTES * n
