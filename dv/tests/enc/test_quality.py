# Encoder quality targets on the RTL

import cocotb
import numpy as np

from encmodel import FLAG_CANDIDATE, IDR, P_FRAME
from enctb import code_and_check, read_rec
from enctb.scenes import regs, side_for, texture

# The model's quality scenes and seeds, at a quarter of the model's size to keep the run short
WIDTH, HEIGHT = 160, 96
QP = 26
SKIP_SHARE = 0.95
INTER_SHARE = 0.90
BYTES_RATIO = 0.30
PSNR_DB = 34.0


def intra():
    return regs(frame_type=IDR, width=WIDTH, height=HEIGHT, qp=QP)


def inter(**fields):
    return regs(frame_type=P_FRAME, frame_num=1, width=WIDTH, height=HEIGHT, qp=QP, **fields)


def mb_total(job):
    done = job.done
    return sum(done[name] for name in ("DONE_SKIP", "DONE_INTER", "DONE_I16", "DONE_I4", "DONE_PCM"))


@cocotb.test()
async def test_static_scene_skip(dut):
    """The P frame of a static scene codes at least 95 % of its MBs as P_Skip"""
    first = texture(WIDTH, HEIGHT, 101)
    bench, jobs = await code_and_check(dut, 101, [(intra(), first, None), (inter(), first, None)],
                                       watchdog=2_000_000)
    p_frame = jobs[1]
    assert mb_total(p_frame) == p_frame.count, f"MB counts add up to {mb_total(p_frame)}, not {p_frame.count}"
    share = p_frame.done["DONE_SKIP"] / p_frame.count
    bench.log.info("static scene: %d of %d MBs P_Skip (%.1f %%, target %.0f %%)", p_frame.done["DONE_SKIP"],
                   p_frame.count, 100 * share, 100 * SKIP_SHARE)
    assert share >= SKIP_SHARE, f"P_Skip share {100 * share:.1f} % below {100 * SKIP_SHARE:.0f} %"


@cocotb.test()
async def test_pan_with_candidate(dut):
    """A pan by (1.25, -0.75) samples, given as the candidate (5, -3): 90 % inter in 30 % of the I bytes"""
    first = texture(WIDTH, HEIGHT, 102, noise=0)
    panned = texture(WIDTH, HEIGHT, 102, shift=(1.25, -0.75), noise=0)
    side = side_for(WIDTH, HEIGHT)
    side["flags"] = FLAG_CANDIDATE
    side["mv_x"] = 5
    side["mv_y"] = -3
    bench, jobs = await code_and_check(dut, 102, [(intra(), first, None), (inter(side_enable=True), panned, side)],
                                       watchdog=2_000_000)
    i_frame, p_frame = jobs
    inter_mbs = p_frame.done["DONE_SKIP"] + p_frame.done["DONE_INTER"]
    share = inter_mbs / p_frame.count
    ratio = p_frame.done["DONE_BYTES"] / i_frame.done["DONE_BYTES"]
    bench.log.info("panned scene: %d of %d MBs inter (%.1f %%, target %.0f %%), P frame %d bytes against I frame "
                   "%d (%.1f %%, target %.0f %%)", inter_mbs, p_frame.count, 100 * share, 100 * INTER_SHARE,
                   p_frame.done["DONE_BYTES"], i_frame.done["DONE_BYTES"], 100 * ratio, 100 * BYTES_RATIO)
    assert share >= INTER_SHARE, f"inter share {100 * share:.1f} % below {100 * INTER_SHARE:.0f} %"
    assert ratio <= BYTES_RATIO, f"P frame bytes {100 * ratio:.1f} % of the I frame's, over {100 * BYTES_RATIO:.0f} %"


@cocotb.test()
async def test_textured_scene_psnr(dut):
    """A textured I frame at QP 26 decodes to a luma PSNR of at least 34 dB"""
    first = texture(WIDTH, HEIGHT, 103)
    bench, jobs = await code_and_check(dut, 103, [(intra(), first, None)], watchdog=2_000_000)

    # Take the REC planes that the block wrote, which the decoder check has matched sample for sample
    luma, _ = read_rec(bench, jobs[0])
    error = luma[:HEIGHT].astype(float) - first[0].astype(float)
    psnr = 10 * np.log10(255.0 ** 2 / np.mean(error ** 2))
    bench.log.info("textured scene: luma PSNR %.2f dB against the source (target %.0f dB)", psnr, PSNR_DB)
    assert psnr >= PSNR_DB, f"luma PSNR {psnr:.2f} dB below {PSNR_DB:.0f} dB"
