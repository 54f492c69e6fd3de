"""Reference decode and loop nest of the sequencer, written from the architecture"""

import os

LANES = int(os.environ.get("SQB_LANES", "16"))
VEC_BITS = int(os.environ.get("SQB_VEC_BITS", "256"))
SPAD_DEPTH = int(os.environ.get("SQB_SPAD_DEPTH", "4096"))
VEC_WORDS = VEC_BITS // 32
SEGS = VEC_BITS // 32
WBUF_ROWS = 16 * 256 // VEC_BITS
BANK_WORDS = 8 * SPAD_DEPTH
THR_ENTRIES = 2048
PLANES = 8

OP_PLANE, OP_BIN, OP_SCORE = 1, 2, 3
MODE_BIN, MODE_PLANE, MODE_SCORE = 0, 1, 2

REJECT = {
    "opcode": 1, "kernel": 2, "stride": 3, "pool": 4, "cin": 5, "cout": 6, "window": 7,
    "wbuf_rows": 8, "plane_not_first": 9, "score_not_last": 10, "src_eq_dst": 11,
    "src_chain": 12, "cin_chain": 13, "thr_range": 14, "no_last": 15, "empty_map": 16,
    "bank_fit": 17,
}

EVT_DONE, EVT_ERROR, EVT_ABORTED, EVT_REJECTED = 0, 1, 2, 3
SRC_DESC_READ, SRC_LUMA_READ, SRC_WEIGHT_READ, SRC_CAND_WRITE = 0, 1, 2, 3
SRC_DESC_CHECK, SRC_FRAME_CLOSED = 4, 5
CL_LUMA, CL_WEIGHT, CL_CAND = 2, 3, 5


def entry(op, k=3, s=1, pool=0, cin=32, cout=32, src=0, dst=1, wt=0, thr=0, cand=0, last=0):
    """Opcode table entry as a dict of its fields."""
    return dict(op=op, k=k, s=s, pool=pool, cin=cin, cout=cout, src=src, dst=dst, wt=wt,
                thr=thr, cand=cand, last=last)


def pack(fields):
    """Pack an entry into its 128-bit word."""
    word = fields["op"] & 0xF
    word |= (fields["k"] & 0x7) << 4
    word |= (fields["s"] & 0x3) << 7
    word |= (fields["pool"] & 0x3) << 9
    word |= (fields["cin"] & 0x1FF) << 11
    word |= (fields["cout"] & 0x1FF) << 20
    word |= (fields["src"] & 1) << 29
    word |= (fields["dst"] & 1) << 30
    word |= (fields["wt"] & 0xFFFFF) << 32
    word |= (fields["thr"] & 0xFFF) << 52
    word |= (fields["cand"] & 1) << 64
    word |= (fields["last"] & 1) << 65
    return word


def pitch(width, words, reader_k):
    """Smallest pitch not below width*words whose phase matches the reader's kernel."""
    value = width * words
    while value % 8 != (reader_k * words) % 8:
        value += 1
    return value


def ceil_div(a, b):
    return -(-a // b)


def check(e, first, index, prev):
    """First failing check of one entry, in the order of the reject reasons."""
    op = e["op"]
    if op not in (OP_PLANE, OP_BIN, OP_SCORE):
        return "opcode"
    kernels = {OP_PLANE: (3, 5), OP_BIN: (1, 3, 5), OP_SCORE: (1, 3)}[op]
    if e["k"] not in kernels:
        return "kernel"
    if e["s"] not in ((1,) if op == OP_SCORE else (1, 2)):
        return "stride"
    if e["pool"] not in ((0,) if op == OP_SCORE else (0, 2)):
        return "pool"
    if op != OP_PLANE and not (32 <= e["cin"] <= 256 and e["cin"] % 32 == 0):
        return "cin"
    if op == OP_SCORE:
        if not 1 <= e["cout"] <= min(LANES, 16):
            return "cout"
    elif not (32 <= e["cout"] <= 256 and e["cout"] % 32 == 0):
        return "cout"
    if op != OP_PLANE and e["k"] * e["k"] * e["cin"] > 2304:
        return "window"
    if op != OP_PLANE and ceil_div(e["k"] * e["k"] * e["cin"] // 32, VEC_WORDS) > WBUF_ROWS:
        return "wbuf_rows"
    if op == OP_PLANE and not first:
        return "plane_not_first"
    if op == OP_SCORE and not e["last"]:
        return "score_not_last"
    if op != OP_PLANE and e["src"] == e["dst"]:
        return "src_eq_dst"
    if op != OP_PLANE and not first and e["src"] != prev["dst"]:
        return "src_chain"
    if op != OP_PLANE and not first and e["cin"] != prev["cout"]:
        return "cin_chain"
    if e["thr"] + e["cout"] - 1 > THR_ENTRIES - 1:
        return "thr_range"
    if index == 63 and not e["last"]:
        return "no_last"
    return None


def decode(table, start, width, height, wt_base):
    """Accepted layers of a job and the rejection that ends it, if any."""
    layers = []
    prev = None
    index = start
    while True:
        e = table.get(index, entry(0))
        first = prev is None
        reason = check(e, first, index, prev)
        if reason is None:
            layer = shape(e, index, first, prev, width, height, wt_base,
                          table.get((index + 1) % 64, entry(0)))
            if layer["out_w"] == 0 or layer["out_h"] == 0:
                reason = "empty_map"
            elif layer["out_h"] * layer["out_pitch"] > BANK_WORDS:
                reason = "bank_fit"
        if reason is not None:
            return layers, (index, REJECT[reason])
        layers.append(layer)
        if e["last"]:
            return layers, None
        prev = layer
        index += 1


def shape(e, index, first, prev, width, height, wt_base, follower):
    op = e["op"]
    mode = {OP_PLANE: MODE_PLANE, OP_BIN: MODE_BIN, OP_SCORE: MODE_SCORE}[op]
    in_w, in_h = (width, height) if first else (prev["out_w"], prev["out_h"])
    gin = 0 if op == OP_PLANE else e["cin"] // 32
    gout = ceil_div(e["cout"], 2) if op == OP_SCORE else e["cout"] // 32
    conv_w = ceil_div(in_w, e["s"])
    conv_h = ceil_div(in_h, e["s"])
    out_w = conv_w // 2 if e["pool"] == 2 else conv_w
    out_h = conv_h // 2 if e["pool"] == 2 else conv_h
    reader_k = 1 if e["last"] else follower["k"]
    ring_words = ceil_div(in_w, 4)
    ring_pitch = ring_words
    while ring_pitch % 8 != 4:
        ring_pitch += 1
    if op == OP_PLANE:
        in_pitch = ring_pitch
    elif first:
        in_pitch = pitch(in_w, gin, e["k"])
    else:
        in_pitch = prev["out_pitch"]
    window = e["k"] * e["k"] * gin
    return dict(
        mode=mode, index=index, k=e["k"], s=e["s"], pool=int(e["pool"] == 2),
        cin=0 if op == OP_PLANE else e["cin"], cout=e["cout"], gin=gin, gout=gout,
        groups=ceil_div(e["cout"], LANES),
        chunks=1 if op == OP_PLANE else ceil_div(window, VEC_WORDS),
        src=(1 - e["dst"]) if op == OP_PLANE else e["src"], dst=e["dst"],
        in_w=in_w, in_h=in_h, in_pitch=in_pitch, conv_w=conv_w, conv_h=conv_h,
        out_w=out_w, out_h=out_h, out_pitch=pitch(out_w, gout, reader_k),
        ring_pitch=ring_pitch, wt_addr=(wt_base + 32 * e["wt"]) & 0xFFFFFFFF,
        thr=e["thr"], last=e["last"],
    )


def issue_stream(layers):
    """Every issue command of a job in order, with the slot of each group."""
    slot = 0
    stream = []
    for layer in layers:
        plane = layer["mode"] == MODE_PLANE
        vectors = PLANES if plane else layer["chunks"]
        columns = list(range(0, layer["conv_w"], SEGS if plane else 1))
        for group in range(layer["groups"]):
            for oy in range(layer["conv_h"]):
                for ox in columns:
                    for chunk in range(vectors):
                        last = chunk == vectors - 1
                        group_last = last and ox == columns[-1] and oy == layer["conv_h"] - 1
                        layer_last = group_last and group == layer["groups"] - 1
                        stream.append((group, slot, ox, oy, chunk, int(chunk == 0), int(last),
                                       int(group_last), int(layer_last)))
            slot ^= 1
    return stream


def group_loads(layers):
    """Weight address, rows and threshold base of every group load in order."""
    loads = []
    for layer in layers:
        for group in range(layer["groups"]):
            size = layer["chunks"] * LANES * VEC_BITS // 8
            loads.append(((layer["wt_addr"] + group * size) & 0xFFFFFFFF, layer["chunks"],
                          (layer["thr"] + group * LANES) % THR_ENTRIES))
    return loads


def luma_need(layer, group, oy):
    """Luma rows that must be in the ring before a plane-mode tile issues."""
    pad = (layer["k"] - 1) // 2
    row = min(layer["s"] * oy + layer["k"] - 1 - pad, layer["in_h"] - 1)
    return group * layer["in_h"] + row + 1


def event(kind, index, payload):
    return (kind << 28) | ((index & 0xFF) << 20) | payload


def evt_done(index, count, trunc):
    return event(EVT_DONE, index, (trunc << 11) | count)


def evt_error(index, source, resp=0, fault=0):
    return event(EVT_ERROR, index, (fault << 8) | (resp << 4) | source)


def evt_aborted(index):
    return event(EVT_ABORTED, index, 0)


def evt_rejected(index, entry_index, reason):
    return event(EVT_REJECTED, index, (reason << 8) | entry_index)
