# HDR block top-level testbench

from .env import CLOCK_NS, FrameError, HdrBench
from .frames import (Allocator, Job, Placement, check_output, check_reads, describe, inject, make_job, ordering,
                     place, predict, read_output, stream_range)
from .regs import FIELDS, REGISTERS, Interrupt, Reason, Stream, bank_base, get_field, make_value, unpack

__all__ = [
    "CLOCK_NS", "FrameError", "HdrBench",
    "Allocator", "Job", "Placement", "check_output", "check_reads", "describe", "inject", "make_job", "ordering",
    "place", "predict", "read_output", "stream_range",
    "FIELDS", "REGISTERS", "Interrupt", "Reason", "Stream", "bank_base", "get_field", "make_value", "unpack",
]
