# Frame encoder: mode decision, reconstruction and CAVLC stream

from dataclasses import dataclass, field

import numpy as np

from .bitstream import START_CODE, BitWriter, emulation_prevention, se_bits
from .cavlc import block_bound, residual_block
from .predict import (DC, EDGE_CORNER, chroma_prediction, chroma_prediction_inter,
                      intra4x4_modes_available, intra4x4_predictions, intra16x16_prediction, luma_prediction)
from .tables import (BLOCK_X, BLOCK_Y, CHROMA_QP, INTER_CBP_CODE, INTRA_CBP_CODE, LAMBDA, MB_BITS_LIMIT, ZIGZAG)
from .transform import (dequantize4x4, dequantize_chroma_dc, dequantize_luma_dc, forward4x4, inverse4x4,
                        join_blocks, quantize4x4, quantize_chroma_dc, quantize_luma_dc, satd4, satd_plane,
                        split_blocks)

IDR, I_FRAME, P_FRAME = 0, 1, 2
I4X4, I16X16, I_PCM, P_L0_16X16, P_SKIP = "I4x4", "I16x16", "I_PCM", "P_L0_16x16", "P_Skip"
INTRA_KINDS = (I4X4, I16X16, I_PCM)

MODE_I4_INTRA_FRAMES, MODE_I4_P_FRAMES, MODE_I16_ALL, MODE_EXTERNAL = 1, 2, 4, 8
FLAG_CANDIDATE, FLAG_FORCE_INTRA = 1, 2
REACH_X, REACH_Y = (-128, 127), (-96, 95)
UNAVAILABLE = np.iinfo(np.int64).max

# Rate of each I4x4 mode given the predicted mode
MODE_RATE = np.where(np.eye(9, dtype=bool), 1, 4)

SIDE_RECORD = np.dtype([("mv_x", "<i2"), ("mv_y", "<i2"), ("qp_offset", "i1"), ("flags", "u1"),
                        ("reserved", "<u2")])


@dataclass
class FrameRegisters:
    frame_type: int = IDR
    qp: int = 26
    chroma_qp_offset: int = 0
    frame_num: int = 0
    log2_max_frame_num: int = 4
    idr_pic_id: int = 0
    pps_id: int = 0
    slice_rows: int = 0
    mode_enable: int = 0xF
    intra_penalty: int = 0
    width: int = 16
    height: int = 16
    side_enable: bool = False


@dataclass
class MacroblockDecision:
    address: int
    kind: str
    qp: int
    cost: int
    cbp: int = 0
    i16_mode: int = None
    i4_modes: list = None
    chroma_mode: int = None
    vector: tuple = (0, 0)
    mvd: tuple = None
    total_coeff: dict = field(default_factory=dict)
    bits: int = 0
    levels: tuple = None


@dataclass
class DoneRecord:
    bytes: int
    skip: int
    inter: int
    i16: int
    i4: int
    pcm: int
    cost: int


@dataclass
class EncodedFrame:
    stream: bytes
    rec_y: np.ndarray
    rec_uv: np.ndarray
    mbs: list
    done: DoneRecord
    dropped: int


def side_records(count):
    return np.zeros(count, dtype=SIDE_RECORD)


def pack_side(records):
    return np.asarray(records, dtype=SIDE_RECORD).tobytes()


def unpack_side(data):
    return np.frombuffer(bytes(data), dtype=SIDE_RECORD)


def pad_source(src_y, src_uv, mb_rows):
    """Repeat the last source row down to the coded height"""
    luma_rows = np.minimum(np.arange(16 * mb_rows), src_y.shape[0] - 1)
    chroma_rows = np.minimum(np.arange(8 * mb_rows), src_uv.shape[0] - 1)
    return src_y[luma_rows].astype(np.int64), src_uv[chroma_rows].astype(np.int64)


def median(a, b, c):
    return a + b + c - min(a, b, c) - max(a, b, c)


def wrap_qp_delta(delta):
    return (delta + 26) % 52 - 26


class _Neighbour:
    __slots__ = ("available", "ref", "vector")

    def __init__(self, available, ref=-1, vector=(0, 0)):
        self.available = available
        self.ref = ref
        self.vector = vector


class FrameEncoder:
    def __init__(self, src_y, src_uv, regs, side=None, ref=None):
        self.regs = regs
        self.columns = regs.width // 16
        self.rows = (regs.height + 15) // 16
        self.count = self.columns * self.rows
        self.src_y, src_uv = pad_source(np.asarray(src_y), np.asarray(src_uv), self.rows)
        self.src_c = np.stack([src_uv[:, 0::2], src_uv[:, 1::2]])
        self.p_frame = regs.frame_type == P_FRAME
        if self.p_frame:
            assert ref is not None, "a P frame needs a reference"
            ref_y, ref_uv = ref
            self.ref_y = np.asarray(ref_y).astype(np.int64)
            ref_uv = np.asarray(ref_uv).astype(np.int64)
            self.ref_c = np.stack([ref_uv[:, 0::2], ref_uv[:, 1::2]])
            assert self.ref_y.shape == (16 * self.rows, 16 * self.columns)
        if regs.side_enable:
            side = unpack_side(side) if isinstance(side, (bytes, bytearray)) else np.asarray(side, SIDE_RECORD)
            assert len(side) >= self.count
        self.side = side if regs.side_enable else None

        # Reconstruction and neighbour state
        self.rec_y = np.zeros((16 * self.rows, 16 * self.columns), dtype=np.int64)
        self.rec_c = np.zeros((2, 8 * self.rows, 8 * self.columns), dtype=np.int64)
        self.kind = [None] * self.count
        self.ref_index = np.full(self.count, -1)
        self.vectors = np.zeros((self.count, 2), dtype=np.int64)
        self.i4_grid = np.full((4 * self.rows, 4 * self.columns), DC)
        self.luma_counts = np.zeros((4 * self.rows, 4 * self.columns), dtype=np.int64)
        self.chroma_counts = np.zeros((2, 2 * self.rows, 2 * self.columns), dtype=np.int64)
        self.dropped = 0
        self.decisions = []

    # Neighbour availability

    def slice_of(self, my):
        rows = self.regs.slice_rows
        return 0 if rows == 0 or rows >= self.rows else my // rows

    def top_available(self, my):
        return my > 0 and self.slice_of(my - 1) == self.slice_of(my)

    def neighbour(self, mx, my):
        if mx < 0 or mx >= self.columns:
            return _Neighbour(False)
        address = my * self.columns + mx
        return _Neighbour(True, int(self.ref_index[address]), tuple(int(v) for v in self.vectors[address]))

    def vector_neighbours(self, mx, my):
        top = self.top_available(my)
        a = self.neighbour(mx - 1, my) if mx > 0 else _Neighbour(False)
        b = self.neighbour(mx, my - 1) if top else _Neighbour(False)
        c = self.neighbour(mx + 1, my - 1) if top else _Neighbour(False)
        if not c.available:
            c = self.neighbour(mx - 1, my - 1) if top else _Neighbour(False)
        return a, b, c

    def predicted_vector(self, mx, my):
        a, b, c = self.vector_neighbours(mx, my)
        if not b.available and not c.available and a.available:
            b = c = a
        matches = [n for n in (a, b, c) if n.ref == 0]
        if len(matches) == 1:
            return matches[0].vector
        return tuple(median(a.vector[i], b.vector[i], c.vector[i]) for i in range(2))

    def skip_vector(self, mx, my):
        a, b, _ = self.vector_neighbours(mx, my)
        if not a.available or not b.available:
            return (0, 0)
        if (a.ref == 0 and a.vector == (0, 0)) or (b.ref == 0 and b.vector == (0, 0)):
            return (0, 0)
        return self.predicted_vector(mx, my)

    # Intra neighbours

    def luma_edges(self, mx, my):
        x0, y0 = 16 * mx, 16 * my
        top_ok = self.top_available(my)
        top = self.rec_y[y0 - 1, x0:x0 + 16] if top_ok else None
        left = self.rec_y[y0:y0 + 16, x0 - 1] if mx > 0 else None
        corner = int(self.rec_y[y0 - 1, x0 - 1]) if top_ok and mx > 0 else None
        return top, left, corner

    def chroma_edges(self, mx, my, component):
        x0, y0 = 8 * mx, 8 * my
        plane = self.rec_c[component]
        top_ok = self.top_available(my)
        top = plane[y0 - 1, x0:x0 + 8] if top_ok else None
        left = plane[y0:y0 + 8, x0 - 1] if mx > 0 else None
        corner = int(plane[y0 - 1, x0 - 1]) if top_ok and mx > 0 else None
        return top, left, corner

    def i16_modes(self, mx, my):
        top, left, corner = self.luma_edges(mx, my)
        modes = [DC]
        if self.regs.mode_enable & MODE_I16_ALL:
            modes = [mode for mode, ok in ((0, top is not None), (1, left is not None), (2, True),
                                           (3, top is not None and left is not None and corner is not None))
                     if ok]
        return {mode: intra16x16_prediction(mode, top, left, corner) for mode in modes}

    def chroma_intra(self, mx, my, source):
        edges = [self.chroma_edges(mx, my, component) for component in range(2)]
        top, left, corner = edges[0]
        modes = [mode for mode, ok in ((0, True), (1, left is not None), (2, top is not None),
                                       (3, top is not None and left is not None and corner is not None)) if ok]
        best = None
        for mode in modes:
            prediction = np.stack([chroma_prediction(mode, *edges[component]) for component in range(2)])
            cost = int(satd_plane(source - prediction).sum())
            if best is None or cost < best[0]:
                best = (cost, mode, prediction)
        return best[1], best[2]

    def i4_predicted_mode(self, mx, my, block, modes):
        bx, by = BLOCK_X[block] // 4, BLOCK_Y[block] // 4
        gx, gy = 4 * mx + bx, 4 * my + by
        if bx > 0:
            left = modes[(by, bx - 1)]
        elif mx > 0:
            left = int(self.i4_grid[gy, gx - 1])
        else:
            return DC
        if by > 0:
            above = modes[(by - 1, bx)]
        elif self.top_available(my):
            above = int(self.i4_grid[gy - 1, gx])
        else:
            return DC
        return min(left, above)

    def intra4x4(self, mx, my, source, qp, lam):
        """The I4x4 block loop: returns cost, modes, levels by block and the reconstruction"""
        x0, y0 = 16 * mx, 16 * my
        top_ok = self.top_available(my)
        right_ok = top_ok and mx + 1 < self.columns

        # Work area: the row above (with the MB above right), the left column and the corner
        work = np.zeros((17, 25), dtype=np.int64)
        if top_ok:
            work[0, 1:17] = self.rec_y[y0 - 1, x0:x0 + 16]
        if right_ok:
            work[0, 17:25] = self.rec_y[y0 - 1, x0 + 16:x0 + 24]
        if mx > 0:
            work[1:17, 0] = self.rec_y[y0:y0 + 16, x0 - 1]
            if top_ok:
                work[0, 0] = self.rec_y[y0 - 1, x0 - 1]

        modes = {}
        levels = np.zeros((16, 4, 4), dtype=np.int64)
        total = 0
        for block in range(16):
            x, y = int(BLOCK_X[block]), int(BLOCK_Y[block])
            top = y > 0 or top_ok
            left = x > 0 or mx > 0
            corner = (x > 0 or mx > 0) and (y > 0 or top_ok)
            if y == 0:
                top_right = top_ok if x + 4 < 16 else right_ok
            elif x + 4 >= 16:
                top_right = False
            else:
                top_right = _block_index(x + 4, y - 1) < block

            edge = np.empty(13, dtype=np.int64)
            edge[:EDGE_CORNER] = work[y + 4:y:-1, x]
            edge[EDGE_CORNER] = work[y, x]
            edge[EDGE_CORNER + 1:EDGE_CORNER + 5] = work[y, x + 1:x + 5]
            edge[EDGE_CORNER + 5:] = work[y, x + 5:x + 9] if top_right else work[y, x + 4]

            predictions = intra4x4_predictions(edge, top, left)
            available = intra4x4_modes_available(top, left, corner)
            predicted = self.i4_predicted_mode(mx, my, block, modes)
            costs = satd4(source[y:y + 4, x:x + 4] - predictions)
            costs = costs + lam * MODE_RATE[predicted]
            costs = np.where(available, costs, UNAVAILABLE)
            mode = int(np.argmin(costs))
            total += int(costs[mode])
            modes[(y // 4, x // 4)] = mode

            # Reconstruct the chosen block before the next one predicts from it
            prediction = predictions[mode]
            level = quantize4x4(forward4x4(source[y:y + 4, x:x + 4] - prediction), qp, intra=True)
            levels[block] = level
            work[y + 1:y + 5, x + 1:x + 5] = np.minimum(np.maximum(prediction + inverse4x4(dequantize4x4(level, qp)),
                                                                   0), 255)
        block_modes = [modes[(BLOCK_Y[block] // 4, BLOCK_X[block] // 4)] for block in range(16)]
        return total, block_modes, levels, work[1:17, 1:17].copy()

    # Residual paths

    def chroma_residual(self, source, prediction, qpc, intra):
        """Chroma DC and AC levels and reconstruction of both components"""
        blocks = forward4x4(split_blocks(source - prediction))
        dc_levels = np.stack([quantize_chroma_dc(blocks[c, :, :, 0, 0], qpc, intra) for c in range(2)])
        ac_levels = quantize4x4(blocks, qpc, intra)
        ac_levels[..., 0, 0] = 0
        recon = np.zeros_like(prediction)
        for c in range(2):
            coefficients = dequantize4x4(ac_levels[c], qpc)
            coefficients[..., 0, 0] = dequantize_chroma_dc(dc_levels[c], qpc)
            recon[c] = np.clip(prediction[c] + join_blocks(inverse4x4(coefficients)), 0, 255)
        return dc_levels, ac_levels, recon

    def luma_residual(self, source, prediction, qp, intra):
        """Levels of sixteen 4x4 blocks (in block order) and the reconstruction"""
        blocks = split_blocks(source - prediction)
        levels = quantize4x4(forward4x4(blocks), qp, intra)
        recon = np.clip(prediction + join_blocks(inverse4x4(dequantize4x4(levels, qp))), 0, 255)
        return levels[BLOCK_Y // 4, BLOCK_X // 4], recon

    def i16_residual(self, source, prediction, qp):
        coefficients = forward4x4(split_blocks(source - prediction))
        dc_levels = quantize_luma_dc(coefficients[..., 0, 0], qp)
        ac_levels = quantize4x4(coefficients, qp, intra=True)
        ac_levels[..., 0, 0] = 0
        scaled = dequantize4x4(ac_levels, qp)
        scaled[..., 0, 0] = dequantize_luma_dc(dc_levels, qp)
        recon = np.clip(prediction + join_blocks(inverse4x4(scaled)), 0, 255)
        return dc_levels, ac_levels[BLOCK_Y // 4, BLOCK_X // 4], recon

    # One MB

    def encode_mb(self, mx, my, qp_pred):
        regs = self.regs
        address = my * self.columns + mx
        x0, y0 = 16 * mx, 16 * my
        source = self.src_y[y0:y0 + 16, x0:x0 + 16]
        source_c = self.src_c[:, 8 * my:8 * my + 8, 8 * mx:8 * mx + 8]
        record = self.side[address] if self.side is not None else None
        offset = int(record["qp_offset"]) if record is not None else 0
        flags = int(record["flags"]) if record is not None else 0
        qp = min(51, max(0, regs.qp + offset))
        lam = LAMBDA[qp]
        force_intra = bool(flags & FLAG_FORCE_INTRA)
        penalty = regs.intra_penalty if self.p_frame else 0

        # Candidates in tie order: (cost, kind, details)
        candidates = []
        skip_vector = predicted = None
        if self.p_frame and not force_intra:
            skip_vector = self.skip_vector(mx, my)
            predicted = self.predicted_vector(mx, my)
            vectors = [skip_vector, (0, 0)]
            if record is not None and flags & FLAG_CANDIDATE and regs.mode_enable & MODE_EXTERNAL:
                vectors.append((int(record["mv_x"]), int(record["mv_y"])))
            seen = []
            for vector in vectors:
                if vector in seen:
                    continue
                seen.append(vector)
                if not (REACH_X[0] <= vector[0] <= REACH_X[1] and REACH_Y[0] <= vector[1] <= REACH_Y[1]):
                    self.dropped += 1
                    continue
                prediction = luma_prediction(self.ref_y, x0, y0, vector)
                mvd = (vector[0] - predicted[0], vector[1] - predicted[1])
                cost = int(satd_plane(source - prediction)) + lam * (se_bits(mvd[0]) + se_bits(mvd[1]) + 1)
                candidates.append((cost, P_L0_16X16, (vector, mvd, prediction)))

        i16 = self.i16_modes(mx, my)
        i16_costs = {mode: int(satd_plane(source - prediction)) + 4 * lam for mode, prediction in i16.items()}
        i16_mode = min(i16_costs, key=lambda mode: (i16_costs[mode], mode))
        candidates.append((i16_costs[i16_mode] + penalty, I16X16, i16_mode))
        i4_enable = MODE_I4_P_FRAMES if self.p_frame else MODE_I4_INTRA_FRAMES
        if regs.mode_enable & i4_enable:
            i4 = self.intra4x4(mx, my, source, qp, lam)
            candidates.append((i4[0] + penalty, I4X4, i4))

        best = candidates[0]
        for candidate in candidates[1:]:
            if candidate[0] < best[0]:
                best = candidate
        cost, kind, details = best
        decision = MacroblockDecision(address=address, kind=kind, qp=qp, cost=cost)
        qpc = CHROMA_QP[min(51, max(0, qp + regs.chroma_qp_offset))]

        # Final pass of the winner
        luma_dc = None
        if kind == P_L0_16X16:
            vector, mvd, prediction = details
            prediction_c = np.stack([chroma_prediction_inter(self.ref_c[c], 8 * mx, 8 * my, vector)
                                     for c in range(2)])
            luma_levels, recon = self.luma_residual(source, prediction, qp, intra=False)
            chroma_dc, chroma_ac, recon_c = self.chroma_residual(source_c, prediction_c, qpc, intra=False)
            decision.vector, decision.mvd = vector, mvd
            if vector == skip_vector and not luma_levels.any() and not chroma_dc.any() and not chroma_ac.any():
                decision.kind = kind = P_SKIP
                decision.mvd = None
        else:
            decision.chroma_mode, prediction_c = self.chroma_intra(mx, my, source_c)
            chroma_dc, chroma_ac, recon_c = self.chroma_residual(source_c, prediction_c, qpc, intra=True)
            if kind == I16X16:
                decision.i16_mode = details
                luma_dc, luma_levels, recon = self.i16_residual(source, i16[details], qp)
            else:
                _, decision.i4_modes, luma_levels, recon = details

        # Bit bound, then the I_PCM fallback
        chroma_ac_blocks = chroma_ac[:, [0, 0, 1, 1], [0, 1, 0, 1]]
        if kind != P_SKIP:
            blocks = [block.ravel()[ZIGZAG] for block in luma_levels]
            blocks += [block.ravel() for block in chroma_dc]
            blocks += [block.ravel()[ZIGZAG] for block in chroma_ac_blocks.reshape(8, 4, 4)]
            if luma_dc is not None:
                blocks.append(luma_dc.ravel()[ZIGZAG])
            bound = 192 + sum(block_bound(block) for block in blocks)
            if bound > MB_BITS_LIMIT:
                decision = MacroblockDecision(address=address, kind=I_PCM, qp=qp, cost=cost)
                kind = I_PCM
                recon = source.copy()
                recon_c = source_c.copy()

        # Coded block pattern and the MB's QP
        if kind in (I_PCM, P_SKIP):
            cbp = 0
        else:
            cbp_luma = 15 if kind == I16X16 and luma_levels.any() else 0
            if kind != I16X16:
                for group in range(4):
                    if luma_levels[4 * group:4 * group + 4].any():
                        cbp_luma |= 1 << group
            cbp_chroma = 2 if chroma_ac.any() else 1 if chroma_dc.any() else 0
            cbp = cbp_luma | cbp_chroma << 4
        decision.cbp = cbp
        if kind in (I_PCM, P_SKIP) or (kind != I16X16 and cbp == 0):
            decision.qp = qp_pred
        decision.levels = None
        if kind not in (I_PCM, P_SKIP):
            decision.levels = (luma_dc, luma_levels, chroma_dc, chroma_ac_blocks)

        # Commit the reconstruction and neighbour state
        self.rec_y[y0:y0 + 16, x0:x0 + 16] = recon
        self.rec_c[:, 8 * my:8 * my + 8, 8 * mx:8 * mx + 8] = recon_c
        self.kind[address] = kind
        grid = (slice(4 * my, 4 * my + 4), slice(4 * mx, 4 * mx + 4))
        if kind in (P_SKIP, P_L0_16X16):
            self.ref_index[address] = 0
            self.vectors[address] = decision.vector
        else:
            decision.vector = (0, 0)
        self.i4_grid[grid] = DC
        if kind == I4X4:
            for block, mode in enumerate(decision.i4_modes):
                self.i4_grid[4 * my + BLOCK_Y[block] // 4, 4 * mx + BLOCK_X[block] // 4] = mode
        return decision

    # MB layer syntax

    def nc_luma(self, gx, gy, top_ok):
        left = self.luma_counts[gy, gx - 1] if gx > 0 else None
        above = self.luma_counts[gy - 1, gx] if gy % 4 or top_ok else None
        return _combine(left, above)

    def nc_chroma(self, component, gx, gy, top_ok):
        left = self.chroma_counts[component, gy, gx - 1] if gx > 0 else None
        above = self.chroma_counts[component, gy - 1, gx] if gy % 2 or top_ok else None
        return _combine(left, above)

    def write_mb(self, writer, decision, mx, my, qp_pred):
        """macroblock_layer(); returns its length in bits"""
        start = writer.length
        kind = decision.kind
        offset = 5 if self.p_frame else 0
        luma = slice(4 * my, 4 * my + 4), slice(4 * mx, 4 * mx + 4)
        chroma = slice(None), slice(2 * my, 2 * my + 2), slice(2 * mx, 2 * mx + 2)
        if kind == I_PCM:
            writer.ue(offset + 25)
            writer.align_zero()
            x0, y0 = 16 * mx, 16 * my
            samples = np.concatenate([self.src_y[y0:y0 + 16, x0:x0 + 16].ravel(),
                                      self.src_c[0, 8 * my:8 * my + 8, 8 * mx:8 * mx + 8].ravel(),
                                      self.src_c[1, 8 * my:8 * my + 8, 8 * mx:8 * mx + 8].ravel()])
            writer.bits("".join(format(int(value), "08b") for value in samples))
            self.luma_counts[luma] = 16
            self.chroma_counts[chroma] = 16
            decision.total_coeff = {"luma": self.luma_counts[luma].copy(),
                                    "chroma_ac": self.chroma_counts[chroma].copy()}
            return writer.length - start

        luma_dc, luma_levels, chroma_dc, chroma_ac = decision.levels
        cbp = decision.cbp
        cbp_luma, cbp_chroma = cbp & 15, cbp >> 4
        if kind == I16X16:
            writer.ue(offset + 1 + decision.i16_mode + 4 * cbp_chroma + (12 if cbp_luma else 0))
            writer.ue(decision.chroma_mode)
        elif kind == I4X4:
            writer.ue(offset)
            for block, mode in enumerate(decision.i4_modes):
                predicted = self._coded_predicted_mode(mx, my, block, decision.i4_modes)
                if mode == predicted:
                    writer.u(1, 1)
                else:
                    writer.u(1, 0)
                    writer.u(3, mode if mode < predicted else mode - 1)
            writer.ue(decision.chroma_mode)
        else:
            writer.ue(0)
            writer.se(decision.mvd[0])
            writer.se(decision.mvd[1])
        if kind != I16X16:
            writer.ue((INTER_CBP_CODE if kind == P_L0_16X16 else INTRA_CBP_CODE)[cbp])
        if cbp or kind == I16X16:
            writer.se(wrap_qp_delta(decision.qp - qp_pred))

        # Residual blocks in the standard's order
        top_ok = self.top_available(my)
        counts = {}
        if kind == I16X16:
            bits, counts["luma_dc"] = residual_block(luma_dc.ravel()[ZIGZAG], self.nc_luma(4 * mx, 4 * my, top_ok))
            writer.bits(bits)
        for block in range(16):
            gx, gy = 4 * mx + BLOCK_X[block] // 4, 4 * my + BLOCK_Y[block] // 4
            total = 0
            if cbp_luma >> (block // 4) & 1:
                scan = luma_levels[block].ravel()[ZIGZAG]
                if kind == I16X16:
                    scan = scan[1:]
                bits, total = residual_block(scan, self.nc_luma(gx, gy, top_ok))
                writer.bits(bits)
            self.luma_counts[gy, gx] = total
        counts["luma"] = self.luma_counts[luma].copy()
        if cbp_chroma:
            for component in range(2):
                bits, counts[f"chroma_dc{component}"] = residual_block(chroma_dc[component].ravel(), -1)
                writer.bits(bits)
        self.chroma_counts[chroma] = 0
        if cbp_chroma == 2:
            for component in range(2):
                for block in range(4):
                    gx, gy = 2 * mx + block % 2, 2 * my + block // 2
                    scan = chroma_ac[component, block].ravel()[ZIGZAG][1:]
                    bits, total = residual_block(scan, self.nc_chroma(component, gx, gy, top_ok))
                    writer.bits(bits)
                    self.chroma_counts[component, gy, gx] = total
        counts["chroma_ac"] = self.chroma_counts[chroma].copy()
        decision.total_coeff = counts
        return writer.length - start

    def _coded_predicted_mode(self, mx, my, block, block_modes):
        modes = {(BLOCK_Y[b] // 4, BLOCK_X[b] // 4): block_modes[b] for b in range(block)}
        return self.i4_predicted_mode(mx, my, block, modes)

    # Slices

    def slice_header(self, writer, first_mb):
        regs = self.regs
        writer.ue(first_mb)
        writer.ue(5 if self.p_frame else 7)
        writer.ue(regs.pps_id)
        writer.u(regs.log2_max_frame_num, regs.frame_num)
        if regs.frame_type == IDR:
            writer.ue(regs.idr_pic_id)
        if self.p_frame:
            writer.u(1, 0)
            writer.u(1, 0)
        if regs.frame_type == IDR:
            writer.u(1, 0)
            writer.u(1, 0)
        else:
            writer.u(1, 0)
        writer.se(regs.qp - 26)
        writer.ue(1)

    def encode(self):
        regs = self.regs
        stream = bytearray()
        header = 0x65 if regs.frame_type == IDR else 0x61
        writer = None
        for my in range(self.rows):
            if writer is None or self.slice_of(my) != self.slice_of(my - 1):
                writer = BitWriter()
                self.slice_header(writer, my * self.columns)
                qp_pred = regs.qp
                skip_run = 0
            for mx in range(self.columns):
                decision = self.encode_mb(mx, my, qp_pred)
                self.decisions.append(decision)
                if decision.kind == P_SKIP:
                    skip_run += 1
                    self.luma_counts[4 * my:4 * my + 4, 4 * mx:4 * mx + 4] = 0
                    self.chroma_counts[:, 2 * my:2 * my + 2, 2 * mx:2 * mx + 2] = 0
                    decision.total_coeff = {"luma": np.zeros((4, 4), dtype=np.int64),
                                            "chroma_ac": np.zeros((2, 2, 2), dtype=np.int64)}
                else:
                    if self.p_frame:
                        writer.ue(skip_run)
                        skip_run = 0
                    decision.bits = self.write_mb(writer, decision, mx, my, qp_pred)
                    assert decision.bits <= MB_BITS_LIMIT, f"MB {decision.address} takes {decision.bits} bits"
                qp_pred = decision.qp
            last_row = my == self.rows - 1 or self.slice_of(my + 1) != self.slice_of(my)
            if last_row:
                if skip_run:
                    writer.ue(skip_run)
                writer.trailing_bits()
                stream += START_CODE + bytes([header]) + emulation_prevention(writer.to_bytes())

        kinds = [decision.kind for decision in self.decisions]
        done = DoneRecord(bytes=len(stream), skip=kinds.count(P_SKIP), inter=kinds.count(P_L0_16X16),
                          i16=kinds.count(I16X16), i4=kinds.count(I4X4), pcm=kinds.count(I_PCM),
                          cost=sum(decision.cost for decision in self.decisions) % (1 << 32))
        rec_uv = np.empty((8 * self.rows, 16 * self.columns), dtype=np.uint8)
        rec_uv[:, 0::2] = self.rec_c[0]
        rec_uv[:, 1::2] = self.rec_c[1]
        return EncodedFrame(stream=bytes(stream), rec_y=self.rec_y.astype(np.uint8), rec_uv=rec_uv,
                            mbs=self.decisions, done=done, dropped=self.dropped)


def _block_index(x, y):
    """luma4x4BlkIdx of the block holding luma sample (x, y) of the MB"""
    return 8 * (y // 8) + 4 * (x // 8) + 2 * ((y % 8) // 4) + (x % 8) // 4


def _combine(left, above):
    if left is not None and above is not None:
        return (int(left) + int(above) + 1) >> 1
    if left is not None:
        return int(left)
    if above is not None:
        return int(above)
    return 0


def encode_frame(src_y, src_uv, regs, side=None, ref=None):
    """Code one frame; ref is the (luma, interleaved chroma) reconstruction of the previous frame"""
    return FrameEncoder(src_y, src_uv, regs, side, ref).encode()
