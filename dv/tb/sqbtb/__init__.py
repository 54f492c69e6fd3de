# Top-level testbench for sqb_top

from .env import CAND_BASE, EVQ_BASE, FRAME_BASE, JOB_BASE, WT_BASE, Testbench, env_flag
from .regs import Client, DescFault, ErrorSource, EventType, Opcode, Reject, Resp
from .ring import Candidate, Descriptor, EventEntry, expect_event

__all__ = [
    "CAND_BASE", "EVQ_BASE", "FRAME_BASE", "JOB_BASE", "WT_BASE", "Testbench", "env_flag",
    "Client", "DescFault", "ErrorSource", "EventType", "Opcode", "Reject", "Resp",
    "Candidate", "Descriptor", "EventEntry", "expect_event",
]
