# Encoder block top-level testbench

from .bench import CLOCK_NS, EncBench, FrameError
from .frames import (Allocator, Job, Planes, check_decoded, check_frame, check_reads, check_writes, describe,
                     frame_registers, make_job, place, predict, read_rec, read_stream)
from .regs import H, REASONS, REGISTERS, STREAMS, error_fields, status_fields
from .steps import code_and_check, code_on, new_jobs, open_bench, push, push_accepted, run_jobs, verify

__all__ = [
    "CLOCK_NS", "EncBench", "FrameError",
    "Allocator", "Job", "Planes", "check_decoded", "check_frame", "check_reads", "check_writes", "describe",
    "frame_registers", "make_job", "place", "predict", "read_rec", "read_stream",
    "H", "REASONS", "REGISTERS", "STREAMS", "error_fields", "status_fields",
    "code_and_check", "code_on", "new_jobs", "open_bench", "push", "push_accepted", "run_jobs", "verify",
]
