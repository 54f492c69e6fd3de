"""CAVLC, MB layer and slice writer after ITU-T Recommendation H.264, clauses 7.3 and 9.2."""

# coeff_token (Table 9-5): lengths and values by nC class, index 4 * TotalCoeff + TrailingOnes
TOKEN_LEN = [
    [1, 0, 0, 0, 6, 2, 0, 0, 8, 6, 3, 0, 9, 8, 7, 5, 10, 9, 8, 6, 11, 10, 9, 7, 13, 11, 10, 8,
     13, 13, 11, 9, 13, 13, 13, 10, 14, 14, 13, 11, 14, 14, 14, 13, 15, 15, 14, 14, 15, 15, 15, 14,
     16, 15, 15, 15, 16, 16, 16, 15, 16, 16, 16, 16, 16, 16, 16, 16],
    [2, 0, 0, 0, 6, 2, 0, 0, 6, 5, 3, 0, 7, 6, 6, 4, 8, 6, 6, 4, 8, 7, 7, 5, 9, 8, 8, 6,
     11, 9, 9, 6, 11, 11, 11, 7, 12, 11, 11, 9, 12, 12, 12, 11, 12, 12, 12, 11, 13, 13, 13, 12,
     13, 13, 13, 13, 13, 14, 13, 13, 14, 14, 14, 13, 14, 14, 14, 14],
    [4, 0, 0, 0, 6, 4, 0, 0, 6, 5, 4, 0, 6, 5, 5, 4, 7, 5, 5, 4, 7, 5, 5, 4, 7, 6, 6, 4,
     7, 6, 6, 4, 8, 7, 7, 5, 8, 8, 7, 6, 9, 8, 8, 7, 9, 9, 8, 8, 9, 9, 9, 8,
     10, 9, 9, 9, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10],
]
TOKEN_VALUE = [
    [1, 0, 0, 0, 5, 1, 0, 0, 7, 4, 1, 0, 7, 6, 5, 3, 7, 6, 5, 3, 7, 6, 5, 4, 15, 6, 5, 4,
     11, 14, 5, 4, 8, 10, 13, 4, 15, 14, 9, 4, 11, 10, 13, 12, 15, 14, 9, 12, 11, 10, 13, 8,
     15, 1, 9, 12, 11, 14, 13, 8, 7, 10, 9, 12, 4, 6, 5, 8],
    [3, 0, 0, 0, 11, 2, 0, 0, 7, 7, 3, 0, 7, 10, 9, 5, 7, 6, 5, 4, 4, 6, 5, 6, 7, 6, 5, 8,
     15, 6, 5, 4, 11, 14, 13, 4, 15, 10, 9, 4, 11, 14, 13, 12, 8, 10, 9, 8, 15, 14, 13, 12,
     11, 10, 9, 12, 7, 11, 6, 8, 9, 8, 10, 1, 7, 6, 5, 4],
    [15, 0, 0, 0, 15, 14, 0, 0, 11, 15, 13, 0, 8, 12, 14, 12, 15, 10, 11, 11, 11, 8, 9, 10,
     9, 14, 13, 9, 8, 10, 9, 8, 15, 14, 13, 13, 11, 14, 10, 12, 15, 10, 13, 12, 11, 14, 9, 12,
     8, 10, 13, 8, 13, 7, 9, 12, 9, 12, 11, 10, 5, 8, 7, 6, 1, 4, 3, 2],
]
CHROMA_DC_TOKEN_LEN = [2, 0, 0, 0, 6, 1, 0, 0, 6, 6, 3, 0, 6, 7, 7, 6, 6, 8, 8, 7]
CHROMA_DC_TOKEN_VALUE = [1, 0, 0, 0, 7, 1, 0, 0, 4, 6, 1, 0, 3, 3, 2, 5, 2, 3, 2, 0]

# total_zeros (Tables 9-7 and 9-8) by TotalCoeff - 1 and total_zeros
ZEROS_LEN = [
    [1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9], [3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6],
    [4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6], [5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5],
    [4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5], [6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6],
    [6, 5, 3, 3, 3, 2, 3, 4, 3, 6], [6, 4, 5, 3, 2, 2, 3, 3, 6], [6, 6, 4, 2, 2, 3, 2, 5],
    [5, 5, 3, 2, 2, 2, 4], [4, 4, 3, 3, 1, 3], [4, 4, 2, 1, 3], [3, 3, 1, 2], [2, 2, 1], [1, 1],
]
ZEROS_VALUE = [
    [1, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 1], [7, 6, 5, 4, 3, 5, 4, 3, 2, 3, 2, 3, 2, 1, 0],
    [5, 7, 6, 5, 4, 3, 4, 3, 2, 3, 2, 1, 1, 0], [3, 7, 5, 4, 6, 5, 4, 3, 3, 2, 2, 1, 0],
    [5, 4, 3, 7, 6, 5, 4, 3, 2, 1, 1, 0], [1, 1, 7, 6, 5, 4, 3, 2, 1, 1, 0],
    [1, 1, 5, 4, 3, 3, 2, 1, 1, 0], [1, 1, 1, 3, 3, 2, 2, 1, 0], [1, 0, 1, 3, 2, 1, 1, 1],
    [1, 0, 1, 3, 2, 1, 1], [0, 1, 1, 2, 1, 3], [0, 1, 1, 1, 1], [0, 1, 1, 1], [0, 1, 1], [0, 1],
]
CHROMA_DC_ZEROS_LEN = [[1, 2, 3, 3], [1, 2, 2], [1, 1]]
CHROMA_DC_ZEROS_VALUE = [[1, 1, 1, 0], [1, 1, 0], [1, 0]]

# run_before (Table 9-10) by min(zerosLeft, 7) - 1 and run_before
RUN_LEN = [
    [1, 1], [1, 2, 2], [2, 2, 2, 2], [2, 2, 2, 3, 3], [2, 2, 3, 3, 3, 3], [2, 3, 3, 3, 3, 3, 3],
    [3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11],
]
RUN_VALUE = [
    [1, 0], [1, 1, 0], [3, 2, 1, 0], [3, 2, 1, 1, 0], [3, 2, 3, 2, 1, 0], [3, 0, 1, 3, 2, 5, 4],
    [7, 6, 5, 4, 3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1],
]

# coded_block_pattern by codeNum (Table 9-4), intra 4x4 and inter columns
CBP_INTRA = [47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46, 16, 3, 5, 10, 12, 19, 21,
             26, 28, 35, 37, 42, 44, 1, 2, 4, 8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40,
             38, 41]
CBP_INTER = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13, 14, 6, 9, 31, 35, 37, 42, 44,
             33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25,
             38, 41]

KINDS = {"I4X4": 0, "I16": 1, "PCM": 2, "INTER": 3, "SKIP": 4}
LEVEL_MAX = 2063


def block_xy(index):
    """Position of a luma 4x4 block, in 4x4 units, from its luma4x4BlkIdx."""
    return (index & 1) | ((index >> 1) & 2), ((index >> 1) & 1) | ((index >> 2) & 2)


def block_index(x, y):
    return 8 * (y >> 1) + 4 * (x >> 1) + 2 * (y & 1) + (x & 1)


# Table entries that the writer has used, for the tests' coverage checks
SEEN = set()


class BitWriter:
    """Bits as a string of '0' and '1', most significant first.

    With marks set, the PCM alignment is kept as an 'A' in the text instead of zero bits, the way
    the coder hands it to the stream writer.
    """

    def __init__(self, marks=False):
        self.bits = []
        self.marks = marks

    def put(self, value, length):
        if length:
            assert 0 <= value < (1 << length), (value, length)
            self.bits.append(format(value, f"0{length}b"))

    def ue(self, value):
        assert value >= 0
        number = value + 1
        self.put(number, 2 * number.bit_length() - 1)

    def se(self, value):
        self.ue(2 * value - 1 if value > 0 else -2 * value)

    def align(self):
        if self.marks:
            self.bits.append("A")
            return
        while len(self) % 8:
            self.put(0, 1)

    def mark(self, text):
        self.bits.append(text)

    def text(self):
        return "".join(self.bits)

    def __len__(self):
        return len(self.text())


def token_class(nc):
    if nc < 2:
        return 0
    if nc < 4:
        return 1
    if nc < 8:
        return 2
    return 3


def write_token(bw, total, ones, nc):
    index = 4 * total + ones
    SEEN.add(("token", -1 if nc == -1 else token_class(nc), total, ones))
    if nc == -1:
        bw.put(CHROMA_DC_TOKEN_VALUE[index], CHROMA_DC_TOKEN_LEN[index])
    elif token_class(nc) == 3:
        bw.put(3 if total == 0 else ((total - 1) << 2) | ones, 6)
    else:
        bw.put(TOKEN_VALUE[token_class(nc)][index], TOKEN_LEN[token_class(nc)][index])


def level_bits(level_code, suffix_length):
    """level_prefix and level_suffix of one level code, as a bit string (clause 9.2.2.1)."""
    if suffix_length == 0:
        if level_code < 14:
            prefix, suffix, size = level_code, 0, 0
        elif level_code < 30:
            prefix, suffix, size = 14, level_code - 14, 4
        else:
            prefix, suffix, size = 15, level_code - 30, 12
    elif (level_code >> suffix_length) < 15:
        prefix = level_code >> suffix_length
        suffix, size = level_code & ((1 << suffix_length) - 1), suffix_length
    else:
        prefix, suffix, size = 15, level_code - (15 << suffix_length), 12
    assert prefix <= 15 and suffix < (1 << 12), (level_code, suffix_length)
    SEEN.add(("level", suffix_length, "escape" if prefix == 15 else "mid" if prefix == 14 and size == 4
              else "short"))
    return "0" * prefix + "1" + (format(suffix, f"0{size}b") if size else ""), prefix


# Residual blocks as written (nC, levels, bits), kept while TRACE is a list
TRACE = None


def write_residual(bw, coeffs, nc, max_coeffs):
    """One residual_block_cavlc() of the coefficients in scan order; returns TotalCoeff."""
    assert len(coeffs) == max_coeffs
    if TRACE is not None:
        start = len(bw.text())
        total = _write_residual(bw, coeffs, nc, max_coeffs)
        TRACE.append((nc, list(coeffs), bw.text()[start:]))
        return total
    return _write_residual(bw, coeffs, nc, max_coeffs)


def _write_residual(bw, coeffs, nc, max_coeffs):
    nonzero = [(pos, c) for pos, c in enumerate(coeffs) if c]
    total = len(nonzero)
    reverse = list(reversed(nonzero))
    ones = 0
    for _, c in reverse:
        if abs(c) == 1 and ones < 3:
            ones += 1
        else:
            break
    write_token(bw, total, ones, nc)
    if total == 0:
        return 0
    for _, c in reverse[:ones]:
        bw.put(1 if c < 0 else 0, 1)
    suffix_length = 1 if total > 10 and ones < 3 else 0
    for i in range(ones, total):
        level = reverse[i][1]
        assert abs(level) <= LEVEL_MAX
        code = 2 * level - 2 if level > 0 else -2 * level - 1
        if i == ones and ones < 3:
            code -= 2
        text, _ = level_bits(code, suffix_length)
        bw.bits.append(text)
        if suffix_length == 0:
            suffix_length = 1
        if abs(level) > (3 << (suffix_length - 1)) and suffix_length < 6:
            suffix_length += 1
    zeros = reverse[0][0] + 1 - total
    if total < max_coeffs:
        SEEN.add(("zeros", nc == -1, total, zeros))
        if nc == -1:
            bw.put(CHROMA_DC_ZEROS_VALUE[total - 1][zeros], CHROMA_DC_ZEROS_LEN[total - 1][zeros])
        else:
            bw.put(ZEROS_VALUE[total - 1][zeros], ZEROS_LEN[total - 1][zeros])
    zeros_left = zeros
    for i in range(total - 1):
        if zeros_left == 0:
            break
        run = reverse[i][0] - reverse[i + 1][0] - 1
        table = min(zeros_left, 7) - 1
        SEEN.add(("run", table, run))
        bw.put(RUN_VALUE[table][run], RUN_LEN[table][run])
        zeros_left -= run
    return total


def new_mb(kind, **fields):
    """An MB record as the coefficient buffer holds it; levels are in scan order."""
    mb = {
        "kind": kind, "i16_mode": 2, "chroma_mode": 0, "prev_flags": [1] * 16, "rem_modes": [0] * 16,
        "mvd": (0, 0), "cbp": 0, "qp": 26, "luma": [[0] * 16 for _ in range(16)],
        "luma_dc": [0] * 16, "chroma_dc": [[0] * 4, [0] * 4],
        "chroma_ac": [[[0] * 16 for _ in range(4)] for _ in range(2)], "pcm": [0] * 384,
    }
    mb.update(fields)
    return mb


def derive_cbp(mb):
    """The coded block pattern that the levels give (I16 luma bit is all or nothing)."""
    luma = 0
    for block in range(16):
        start = 1 if mb["kind"] == "I16" else 0
        if any(mb["luma"][block][start:]):
            luma |= 1 << (block // 4)
    if mb["kind"] == "I16" and luma:
        luma = 15
    if any(any(mb["chroma_ac"][c][b][1:]) for c in range(2) for b in range(4)):
        chroma = 2
    elif any(any(mb["chroma_dc"][c]) for c in range(2)):
        chroma = 1
    else:
        chroma = 0
    return luma | (chroma << 4)


def luma_counts(mb):
    start = 1 if mb["kind"] == "I16" else 0
    return [sum(1 for c in mb["luma"][b][start:] if c) for b in range(16)]


def chroma_counts(mb):
    return [sum(1 for c in mb["chroma_ac"][c][b][1:] if c) for c in range(2) for b in range(4)]


class SliceWriter:
    """The MB layer of one slice, with its neighbour counts and QP prediction."""

    def __init__(self, bw, p_slice, slice_qp, mb_columns):
        self.bw = bw
        self.p_slice = p_slice
        self.qp_pred = slice_qp
        self.skip_run = 0
        self.columns = mb_columns
        self.above = {}
        self.left = None
        self.max_prefix = 0

    def effective_counts(self, mb):
        """Counts of an MB as its neighbours see them."""
        if mb["kind"] == "PCM":
            return [16] * 16, [16] * 8
        if mb["kind"] == "SKIP":
            return [0] * 16, [0] * 8
        cbp = mb["cbp"]
        counts = luma_counts(mb)
        if mb["kind"] == "I16":
            luma = counts if cbp & 15 else [0] * 16
        else:
            luma = [counts[b] if (cbp >> (b // 4)) & 1 else 0 for b in range(16)]
        chroma = chroma_counts(mb) if (cbp >> 4) == 2 else [0] * 8
        return luma, chroma

    def luma_nc(self, block, current, avail_a, avail_b, mx):
        x, y = block_xy(block)
        if x:
            left = current[block_index(x - 1, y)]
        elif avail_a:
            left = self.left[0][block_index(3, y)]
        else:
            left = None
        if y:
            up = current[block_index(x, y - 1)]
        elif avail_b:
            up = self.above[mx][0][block_index(x, 3)]
        else:
            up = None
        return combine(left, up)

    def chroma_nc(self, component, block, current, avail_a, avail_b, mx):
        x, y = block & 1, block >> 1
        if x:
            left = current[4 * component + block - 1]
        elif avail_a:
            left = self.left[1][4 * component + 2 * y + 1]
        else:
            left = None
        if y:
            up = current[4 * component + block - 2]
        elif avail_b:
            up = self.above[mx][1][4 * component + 2 + x]
        else:
            up = None
        return combine(left, up)

    def write(self, mb, mx, avail_a, avail_b, last):
        """Code one MB; last closes the slice with the trailing skips."""
        bw = self.bw
        kind = mb["kind"]
        luma_eff, chroma_eff = self.effective_counts(mb)
        if kind == "SKIP":
            self.skip_run += 1
        else:
            if self.p_slice:
                bw.ue(self.skip_run)
                self.skip_run = 0
            self.write_coded(mb, mx, avail_a, avail_b, luma_eff, chroma_eff)
        if last and self.p_slice and self.skip_run:
            bw.ue(self.skip_run)
        self.above[mx] = (luma_eff, chroma_eff)
        self.left = (luma_eff, chroma_eff)

    def write_coded(self, mb, mx, avail_a, avail_b, luma_eff, chroma_eff):
        bw = self.bw
        kind = mb["kind"]
        cbp = mb["cbp"]
        offset = 5 if self.p_slice else 0
        if kind == "I4X4":
            bw.ue(offset)
        elif kind == "I16":
            bw.ue(offset + 1 + mb["i16_mode"] + 4 * (cbp >> 4) + (12 if cbp & 15 else 0))
        elif kind == "PCM":
            bw.ue(offset + 25)
            bw.align()
            for sample in mb["pcm"]:
                bw.put(sample, 8)
            return
        else:
            bw.ue(0)
        if kind == "I4X4":
            for block in range(16):
                if mb["prev_flags"][block]:
                    bw.put(1, 1)
                else:
                    bw.put(mb["rem_modes"][block], 4)
        if kind in ("I4X4", "I16"):
            bw.ue(mb["chroma_mode"])
        if kind == "INTER":
            bw.se(mb["mvd"][0])
            bw.se(mb["mvd"][1])
        if kind != "I16":
            table = CBP_INTER if kind == "INTER" else CBP_INTRA
            bw.ue(table.index(cbp))
        if kind == "I16" or cbp:
            delta = mb["qp"] - self.qp_pred
            if delta > 25:
                delta -= 52
            elif delta < -26:
                delta += 52
            bw.se(delta)
            self.qp_pred = mb["qp"]
        self.write_residual(mb, mx, avail_a, avail_b, luma_eff, chroma_eff)

    def write_residual(self, mb, mx, avail_a, avail_b, luma_eff, chroma_eff):
        bw = self.bw
        cbp = mb["cbp"]
        if mb["kind"] == "I16":
            write_residual(bw, mb["luma_dc"], self.luma_nc(0, luma_eff, avail_a, avail_b, mx), 16)
        for block in range(16):
            if mb["kind"] == "I16":
                if cbp & 15:
                    nc = self.luma_nc(block, luma_eff, avail_a, avail_b, mx)
                    write_residual(bw, mb["luma"][block][1:], nc, 15)
            elif (cbp >> (block // 4)) & 1:
                nc = self.luma_nc(block, luma_eff, avail_a, avail_b, mx)
                write_residual(bw, mb["luma"][block], nc, 16)
        if cbp >> 4:
            for component in range(2):
                write_residual(bw, mb["chroma_dc"][component], -1, 4)
        if (cbp >> 4) == 2:
            for component in range(2):
                for block in range(4):
                    nc = self.chroma_nc(component, block, chroma_eff, avail_a, avail_b, mx)
                    write_residual(bw, mb["chroma_ac"][component][block][1:], nc, 15)


def combine(left, up):
    if left is not None and up is not None:
        return (left + up + 1) >> 1
    if left is not None:
        return left
    if up is not None:
        return up
    return 0


def slice_header(bw, first_mb, frame):
    """slice_header() for the block's subset (clause 7.3.3)."""
    bw.ue(first_mb)
    bw.ue(5 if frame["type"] == "P" else 7)
    bw.ue(frame["pps_id"])
    bw.put(frame["frame_num"], frame["log2_max_frame_num"])
    if frame["type"] == "IDR":
        bw.ue(frame["idr_pic_id"])
    if frame["type"] == "P":
        bw.put(0, 2)
    if frame["type"] == "IDR":
        bw.put(0, 2)
    else:
        bw.put(0, 1)
    bw.se(frame["qp"] - 26)
    bw.ue(1)


def trailing_bits(bw):
    bw.put(1, 1)
    while len(bw) % 8:
        bw.put(0, 1)


def escape(payload):
    """Emulation prevention over a NAL payload (clause 7.4.1)."""
    out = bytearray()
    zeros = 0
    for byte in payload:
        if zeros == 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


def bits_to_bytes(text):
    assert len(text) % 8 == 0
    return bytes(int(text[i:i + 8], 2) for i in range(0, len(text), 8))


def nal(header_byte, rbsp_bits):
    return b"\x00\x00\x00\x01" + bytes([header_byte]) + escape(bits_to_bytes(rbsp_bits))


def frame_stream(frame, mbs, columns, slice_rows=0):
    """Every slice of a frame as the stream writer emits it; mbs in raster order."""
    rows = len(mbs) // columns
    per_slice = rows if slice_rows == 0 or slice_rows >= rows else slice_rows
    out = b""
    for first_row in range(0, rows, per_slice):
        bw = BitWriter()
        first_mb = first_row * columns
        slice_header(bw, first_mb, frame)
        writer = SliceWriter(bw, frame["type"] == "P", frame["qp"], columns)
        end = min(rows, first_row + per_slice) * columns
        for address in range(first_mb, end):
            mx, my = address % columns, address // columns
            writer.write(mbs[address], mx, mx > 0, my > first_row, address == end - 1)
        trailing_bits(bw)
        out += nal(0x65 if frame["type"] == "IDR" else 0x61, bw.text())
    return out


def sps_pps(width, height, log2_max_frame_num, pps_id=0, chroma_qp_offset=0):
    """The parameter sets that firmware writes for the block's streams."""
    columns, rows = width // 16, (height + 15) // 16
    bw = BitWriter()
    bw.put(66, 8)
    bw.put(0b11000000, 8)
    bw.put(31, 8)
    bw.ue(0)
    bw.ue(log2_max_frame_num - 4)
    bw.ue(2)
    bw.ue(1)
    bw.put(0, 1)
    bw.ue(columns - 1)
    bw.ue(rows - 1)
    bw.put(1, 1)
    bw.put(1, 1)
    crop = (16 * rows - height) // 2
    bw.put(1, 1)
    bw.ue(0)
    bw.ue(0)
    bw.ue(0)
    bw.ue(crop)
    bw.put(0, 1)
    trailing_bits(bw)
    sps = nal(0x67, bw.text())
    bw = BitWriter()
    bw.ue(pps_id)
    bw.ue(0)
    bw.put(0, 1)
    bw.put(0, 1)
    bw.ue(0)
    bw.ue(0)
    bw.ue(0)
    bw.put(0, 1)
    bw.put(0, 2)
    bw.se(0)
    bw.se(0)
    bw.se(chroma_qp_offset)
    bw.put(1, 1)
    bw.put(0, 1)
    bw.put(0, 1)
    trailing_bits(bw)
    return sps + nal(0x68, bw.text())


HEADER_FIELDS = [
    ("kind", 3), ("i16_mode", 2), ("chroma_mode", 2), ("prev_flags", 16), ("rem_modes", 48),
    ("mvd_x", 16), ("mvd_y", 16), ("cbp", 6), ("qp", 6), ("luma_counts", 80),
    ("chroma_counts", 40), ("addr", 14), ("last_in_frame", 1), ("last_in_slice", 1),
    ("first_in_slice", 1), ("avail_b", 1), ("avail_a", 1), ("spare", 2),
]


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def header_row(mb, address, first, last_slice, last_frame, avail_a, avail_b):
    """Row 0 of the coefficient buffer, as the package's coef_header_t lays it out."""
    fields = {
        "kind": KINDS[mb["kind"]], "i16_mode": mb["i16_mode"], "chroma_mode": mb["chroma_mode"],
        "prev_flags": pack(mb["prev_flags"], 1), "rem_modes": pack(mb["rem_modes"], 3),
        "mvd_x": mb["mvd"][0], "mvd_y": mb["mvd"][1], "cbp": mb["cbp"], "qp": mb["qp"],
        "luma_counts": pack(luma_counts(mb), 5), "chroma_counts": pack(chroma_counts(mb), 5),
        "addr": address, "last_in_frame": int(last_frame), "last_in_slice": int(last_slice),
        "first_in_slice": int(first), "avail_b": int(avail_b), "avail_a": int(avail_a), "spare": 0,
    }
    word = 0
    shift = 0
    for name, width in HEADER_FIELDS:
        word |= (fields[name] & ((1 << width) - 1)) << shift
        shift += width
    assert shift == 256
    return word


def mb_rows(mb):
    """Rows 1 to 26 of the coefficient buffer: sixteen 16-bit levels a row, first in the low bits."""
    rows = {}
    if mb["kind"] == "PCM":
        for row in range(12):
            rows[1 + row] = sum(mb["pcm"][32 * row + k] << (8 * k) for k in range(32))
        return rows
    for block in range(16):
        rows[1 + block] = pack(mb["luma"][block], 16)
    rows[17] = pack(mb["luma_dc"], 16)
    for component in range(2):
        for block in range(4):
            rows[18 + 4 * component + block] = pack(mb["chroma_ac"][component][block], 16)
    rows[26] = pack(mb["chroma_dc"][0] + mb["chroma_dc"][1], 16)
    return rows
