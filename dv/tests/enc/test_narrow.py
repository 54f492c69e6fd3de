# Encoder build with a 256-sample line store

import cocotb

from encmodel import IDR, P_FRAME
from enctb import REASONS, H, code_on, frame_registers, new_jobs, open_bench
from enctb.scenes import moved, regs, texture

MAX_WIDTH = 256


@cocotb.test()
async def test_widest_frame(dut):
    """CONFIG reports 256, a 256-wide IDR and P frame match the model and 272 is refused"""
    bench, rng, allocator = await open_bench(dut, 400)
    config = await bench.read("CONFIG")
    assert H.CONFIG_MAX_WIDTH(config) == MAX_WIDTH, f"CONFIG.MAX_WIDTH {H.CONFIG_MAX_WIDTH(config)}"
    first = texture(MAX_WIDTH, 32, 400)
    await code_on(bench, allocator, [(regs(frame_type=IDR, width=MAX_WIDTH, height=32), first, None),
                                     (regs(frame_type=P_FRAME, frame_num=1, width=MAX_WIDTH, height=32),
                                      moved(first, 2, 1, 401), None)])
    wide = new_jobs(bench, allocator, [(regs(frame_type=IDR, width=MAX_WIDTH, height=16),
                                        texture(MAX_WIDTH, 16, 402), None)], first_id=9)[0]
    values = frame_registers(wide)
    values.update(FRAME_WIDTH=MAX_WIDTH + 16, SRC_STRIDE=512, REC_STRIDE=512)
    reason, _ = await bench.push_values(values)
    assert reason == REASONS["WIDTH"], f"a {MAX_WIDTH + 16}-wide frame gave reason {reason}"
