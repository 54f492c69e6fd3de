# HDR block registers

from enum import IntEnum

REGISTERS = {
    "ID": 0x000, "CONFIG": 0x004, "CTRL": 0x008, "STATUS": 0x00C, "INT_STATUS": 0x010, "INT_ENABLE": 0x014,
    "PUSH": 0x018, "PUSH_STATUS": 0x01C, "ERR_STATUS": 0x020, "DONE_STATUS": 0x024,
    "PERF_CYCLES": 0x030, "PERF_WAIT_E0": 0x034, "PERF_WAIT_E1": 0x038, "PERF_WAIT_E2": 0x03C,
    "PERF_WAIT_REF": 0x040, "PERF_WAIT_OUT": 0x044,
    "FRAME_WIDTH": 0x100, "FRAME_HEIGHT": 0x104, "FRAME_MODE": 0x108, "FRAME_ID": 0x10C,
    "E0_BASE": 0x110, "E0_STRIDE": 0x114, "E1_BASE": 0x118, "E1_STRIDE": 0x11C,
    "E2_BASE": 0x120, "E2_STRIDE": 0x124, "REF_BASE": 0x128, "REF_STRIDE": 0x12C,
    "OUT_BASE": 0x130, "OUT_STRIDE": 0x134, "STATS_BASE": 0x138, "E1_RATIO": 0x13C, "E2_RATIO": 0x140,
    "BLACK_R": 0x200, "BLACK_GR": 0x204, "BLACK_GB": 0x208, "BLACK_B": 0x20C,
    "SAT_LEVEL": 0x210, "DARK_LEVEL": 0x214, "SIGMA_K": 0x218,
}

# Field positions as (low bit, width)
FIELDS = {
    "CONFIG": {"MAX_WIDTH": (0, 13), "STREAM_BEATS": (16, 8)},
    "CTRL": {"ENABLE": (0, 1), "ABORT": (1, 1), "RESUME": (2, 1)},
    "STATUS": {"BUSY": (0, 1), "HALTED": (1, 1), "ABORTING": (2, 1), "QUEUE_LEVEL": (4, 2)},
    "INT_STATUS": {"FRAME_DONE": (0, 1), "FRAME_ERROR": (1, 1), "PUSH_REFUSED": (2, 1), "ABORT_DONE": (3, 1)},
    "PUSH_STATUS": {"REASON": (0, 4), "FRAME_ID": (16, 16)},
    "ERR_STATUS": {"STREAM": (0, 3), "RESP": (4, 2), "VALID": (8, 1), "FRAME_ID": (16, 16)},
    "DONE_STATUS": {"FRAME_ID": (0, 16), "COUNT": (16, 16)},
    "FRAME_MODE": {"CFA": (0, 2), "EXPOSURES": (4, 3), "REF_ENABLE": (8, 1), "BANK": (12, 1)},
}

ID_VALUE = 0x5148_4452
BANK_SIZE = 0x1000
STATS_ALIGN = 512


def bank_base(bank):
    return BANK_SIZE * (bank + 1)


class Interrupt(IntEnum):
    FRAME_DONE = 1
    FRAME_ERROR = 2
    PUSH_REFUSED = 4
    ABORT_DONE = 8


class Reason(IntEnum):
    ACCEPTED = 0
    FULL = 1
    WIDTH = 2
    HEIGHT = 3
    EXPOSURES = 4
    RATIO = 5
    ALIGN = 6
    STRIDE = 7


class Stream(IntEnum):
    E0 = 0
    E1 = 1
    E2 = 2
    REF = 3
    OUT = 4
    STATS = 5


def get_field(register, name, value):
    low, width = FIELDS[register][name]
    return value >> low & ((1 << width) - 1)


def make_value(register, **fields):
    value = 0
    for name, field_value in fields.items():
        low, width = FIELDS[register][name]
        value |= (int(field_value) & ((1 << width) - 1)) << low
    return value


def unpack(register, value):
    return {name: get_field(register, name, value) for name in FIELDS[register]}
