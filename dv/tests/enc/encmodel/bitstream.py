# Bit writer, NAL units and parameter sets

START_CODE = b"\x00\x00\x00\x01"


def ue_code(value):
    """Exp-Golomb code of an unsigned value as a bit string"""
    assert value >= 0
    body = format(value + 1, "b")
    return "0" * (len(body) - 1) + body


def se_code(value):
    return ue_code(2 * value - 1 if value > 0 else -2 * value)


def ue_bits(value):
    return 2 * (value + 1).bit_length() - 1


def se_bits(value):
    return ue_bits(2 * value - 1 if value > 0 else -2 * value)


class BitWriter:
    def __init__(self):
        self.parts = []
        self.length = 0

    def bits(self, text):
        self.parts.append(text)
        self.length += len(text)

    def u(self, width, value):
        if width:
            assert 0 <= value < (1 << width), (width, value)
            self.bits(format(value, f"0{width}b"))

    def ue(self, value):
        self.bits(ue_code(value))

    def se(self, value):
        self.bits(se_code(value))

    def byte_aligned(self):
        return self.length % 8 == 0

    def align_zero(self):
        if self.length % 8:
            self.bits("0" * (8 - self.length % 8))

    def trailing_bits(self):
        self.bits("1")
        self.align_zero()

    def to_bytes(self):
        assert self.length % 8 == 0
        text = "".join(self.parts)
        return int(text, 2).to_bytes(self.length // 8, "big") if text else b""


def emulation_prevention(payload):
    """Insert 03 after two zero bytes wherever the next byte is 00 to 03"""
    out = bytearray()
    zeros = 0
    for byte in payload:
        if zeros >= 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


def nal_unit(header, rbsp):
    return START_CODE + bytes([header]) + emulation_prevention(rbsp)


def write_sps(width, height, log2_max_frame_num=4, level_idc=31):
    """Sequence parameter set NAL unit with the fields that the block's slices assume"""
    mb_columns = width // 16
    mb_rows = (height + 15) // 16
    writer = BitWriter()
    writer.u(8, 66)

    # constraint_set0 and constraint_set1, the rest and the reserved bits zero
    writer.u(8, 0xC0)
    writer.u(8, level_idc)
    writer.ue(0)
    writer.ue(log2_max_frame_num - 4)
    writer.ue(2)
    writer.ue(1)
    writer.u(1, 0)
    writer.ue(mb_columns - 1)
    writer.ue(mb_rows - 1)
    writer.u(1, 1)
    writer.u(1, 1)

    # Crop the repeated rows, in units of two luma rows
    crop = (16 * mb_rows - height) // 2
    writer.u(1, 1 if crop else 0)
    if crop:
        writer.ue(0)
        writer.ue(0)
        writer.ue(0)
        writer.ue(crop)
    writer.u(1, 0)
    writer.trailing_bits()
    return nal_unit(0x67, writer.to_bytes())


def write_pps(pps_id=0, chroma_qp_offset=0):
    writer = BitWriter()
    writer.ue(pps_id)
    writer.ue(0)
    writer.u(1, 0)
    writer.u(1, 0)
    writer.ue(0)
    writer.ue(0)
    writer.ue(0)
    writer.u(1, 0)
    writer.u(2, 0)
    writer.se(0)
    writer.se(0)
    writer.se(chroma_qp_offset)
    writer.u(1, 1)
    writer.u(1, 0)
    writer.u(1, 0)
    writer.trailing_bits()
    return nal_unit(0x68, writer.to_bytes())
