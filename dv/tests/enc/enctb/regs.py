# Encoder register map from the software header

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[4] / "sw" / "sqb_enc_regs.h"
PREFIX = "SQB_ENC_"

# Header sections whose defines are register offsets
OFFSET_SECTIONS = ("Register offsets", "Done record", "Performance counters", "Frame registers")

DEFINE = re.compile(r"#define\s+(\w+)(\(([\w\s,]*)\))?\s+(.*)")
COMMENT = re.compile(r"/\*\s*(.*?)\s*\*/")


def _to_python(text):
    """C integer expression of the header as Python source"""
    text = COMMENT.sub("", text).replace("(uint32_t)", "")

    # Integer division, as in C on unsigned operands
    text = text.replace("/", "//")
    return re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", text)


def _logical_lines(text):
    """Header lines with backslash continuations joined"""
    joined = []
    pending = ""
    for line in text.splitlines():
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        joined.append(pending + line)
        pending = ""
    return joined


class Header:
    """Constants, field macros and register offsets of the header, without the prefix"""

    def __init__(self, path=HEADER):
        self.registers = {}
        self.constants = {}
        self.macros = {}
        section = ""
        for line in _logical_lines(Path(path).read_text()):
            line = line.strip()
            comment = COMMENT.fullmatch(line)
            if comment:
                section = comment.group(1)
                continue
            match = DEFINE.match(line)
            if not match or not match.group(1).startswith(PREFIX) or match.group(1).endswith("_H"):
                continue
            name = match.group(1)[len(PREFIX):]
            body = _to_python(match.group(4).strip())
            if match.group(2) is not None:
                arguments = match.group(3)
                self.macros[name] = eval(f"lambda {arguments}: {body}")  # noqa: S307
                continue
            value = eval(body, {}, dict(self.constants))  # noqa: S307
            self.constants[name] = value
            if section in OFFSET_SECTIONS:
                self.registers[name] = value
        if not self.registers:
            raise RuntimeError(f"no register offsets found in {path}")

    def __getattr__(self, name):
        if name in ("registers", "constants", "macros"):
            raise AttributeError(name)
        if name in self.constants:
            return self.constants[name]
        if name in self.macros:
            return self.macros[name]
        raise AttributeError(f"{PREFIX}{name} is not in the header")


H = Header()
REGISTERS = H.registers

# Streams as ERR_STATUS numbers them
STREAMS = {name: H.constants[f"STREAM_{name}"] for name in ("SIDE", "SRC", "REF", "REC", "OUT")}

# Push refusal reasons by name
REASONS = {name[len("PUSH_"):]: value for name, value in H.constants.items()
           if name.startswith("PUSH_") and name != "PUSH_GO" and name not in REGISTERS}


def status_fields(value):
    return {"BUSY": bool(value & H.STATUS_BUSY), "HALTED": bool(value & H.STATUS_HALTED),
            "ABORTING": bool(value & H.STATUS_ABORTING), "QUEUE_LEVEL": H.STATUS_LEVEL(value)}


def error_fields(value):
    return {"STREAM": H.ERR_STREAM(value), "RESP": H.ERR_RESP(value), "OVERFLOW": bool(value & H.ERR_OVERFLOW),
            "VALID": bool(value & H.ERR_VALID), "FRAME_ID": H.ERR_FRAME_ID(value)}
