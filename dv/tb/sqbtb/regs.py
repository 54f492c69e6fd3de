# Register map and field codes

from enum import IntEnum

# Register offsets
REGISTERS = {
    "ID": 0x0000,
    "CTRL": 0x0004,
    "STATUS": 0x0008,
    "INT_STATUS": 0x000C,
    "INT_ENABLE": 0x0010,
    "JOB_BASE": 0x0014,
    "JOB_SIZE": 0x0018,
    "JOB_PROD": 0x001C,
    "JOB_CONS": 0x0020,
    "JOB_FETCH": 0x0024,
    "EVQ_BASE": 0x0028,
    "EVQ_SIZE": 0x002C,
    "EVQ_PROD": 0x0030,
    "FRAME_THRESH": 0x0034,
    "FRAME_COUNT": 0x0038,
    "COAL_TIMEOUT": 0x003C,
    "RETRY": 0x0040,
    "WT_BASE": 0x0044,
    "CAND_THRESH": 0x0048,
    "LAST_ERROR": 0x004C,
    "DBG_ADDR": 0x0050,
    "DBG_DATA": 0x0054,
    "BUILD": 0x0058,
    "PERF_TOTAL": 0x0080,
    "PERF_ISSUE": 0x0084,
    "PERF_STALL_WEIGHT": 0x0088,
    "PERF_STALL_INPUT": 0x008C,
    "PERF_STALL_CREDIT": 0x0090,
    "PERF_STALL_BANK": 0x0094,
    "PERF_MAX_GAP": 0x0098,
    "PERF_LAYERS": 0x009C,
}

PERF_LAYER_BASE = 0x0100
OPC_WINDOW = 0x1000
THR_WINDOW = 0x2000
BLOCK_ID = 0x53514231

READ_ONLY = ("ID", "STATUS", "JOB_CONS", "JOB_FETCH", "EVQ_PROD", "FRAME_COUNT", "BUILD",
             "PERF_TOTAL", "PERF_ISSUE", "PERF_STALL_WEIGHT", "PERF_STALL_INPUT",
             "PERF_STALL_CREDIT", "PERF_STALL_BANK", "PERF_MAX_GAP", "PERF_LAYERS")

# Field positions, as (lsb, width)
FIELDS = {
    "CTRL": {"ENABLE": (0, 1), "ABORT": (1, 1), "EVQ_RESTART": (2, 1), "SOFT_RESET": (3, 1)},
    "STATUS": {"BUSY": (0, 1), "HALTED": (1, 1), "EVQ_STOPPED": (2, 1), "EVQ_OVERFLOW": (3, 1),
               "FRAME_OPEN": (4, 1), "SOFT_RESET": (5, 1)},
    "INT_STATUS": {"FRAME": (0, 1), "ERROR": (1, 1), "EVQ_OVERFLOW": (2, 1), "EVQ_FAULT": (3, 1)},
    "INT_ENABLE": {"FRAME": (0, 1), "ERROR": (1, 1), "EVQ_OVERFLOW": (2, 1), "EVQ_FAULT": (3, 1)},
    "LAST_ERROR": {"INDEX": (0, 8), "CLIENT": (8, 3), "RESP": (12, 2), "SET": (31, 1)},
    "BUILD": {"LANES": (0, 8), "VEC_WORDS": (8, 8), "SPAD_DEPTH": (16, 16)},
}


def field_mask(register, name):
    lsb, width = FIELDS[register][name]
    return ((1 << width) - 1) << lsb


def get_field(register, name, value):
    lsb, width = FIELDS[register][name]
    return (value >> lsb) & ((1 << width) - 1)


def make_value(register, **fields):
    value = 0
    for name, field_value in fields.items():
        lsb, width = FIELDS[register][name]
        assert 0 <= field_value < (1 << width), f"{register}.{name} out of range"
        value |= field_value << lsb
    return value


class Resp(IntEnum):
    OKAY = 0
    EXOKAY = 1
    SLVERR = 2
    DECERR = 3


class Opcode(IntEnum):
    NONE = 0
    CONV_PLANE8 = 1
    CONV_BIN = 2
    SCORE = 3


class EventType(IntEnum):
    DONE = 0
    JOB_ERROR = 1
    ABORTED = 2
    REJECTED = 3


class ErrorSource(IntEnum):
    DESC_READ = 0
    LUMA_READ = 1
    WEIGHT_READ = 2
    CAND_WRITE = 3
    DESC_CHECK = 4
    FRAME_CLOSED = 5


class DescFault(IntEnum):
    OK = 0
    WIDTH = 1
    HEIGHT = 2
    TABLE_START = 3
    CAND_ALIGN = 4


class Reject(IntEnum):
    NONE = 0
    OPCODE = 1
    KERNEL = 2
    STRIDE = 3
    POOL = 4
    CIN = 5
    COUT = 6
    WINDOW = 7
    WBUF_ROWS = 8
    PLANE_NOT_FIRST = 9
    SCORE_NOT_LAST = 10
    SRC_EQ_DST = 11
    SRC_CHAIN = 12
    CIN_CHAIN = 13
    THR_RANGE = 14
    NO_LAST = 15
    EMPTY_MAP = 16
    BANK_FIT = 17


class Client(IntEnum):
    DESC = 0
    SLOT = 1
    LUMA = 2
    WEIGHT = 3
    EVENT = 4
    CAND = 5


# Opcode entry fields, as (lsb, width) in the 128-bit entry
ENTRY_FIELDS = {
    "opcode": (0, 4),
    "k": (4, 3),
    "s": (7, 2),
    "pool": (9, 2),
    "cin": (11, 9),
    "cout": (20, 9),
    "src": (29, 1),
    "dst": (30, 1),
    "wt": (32, 20),
    "thr": (52, 12),
    "cand": (64, 1),
    "last": (65, 1),
}

# Sizes seen by firmware
DESC_BYTES = 32
CAND_BYTES = 64
CAND_CAP = 1024
OPC_ENTRIES = 64
THR_ENTRIES = 2048
JOB_RING_MAX = 256
EVQ_MAX = 4096
EVT_FIFO_DEPTH = 8
