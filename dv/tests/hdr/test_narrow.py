# HDR block frames on the 256-pixel build

import cocotb
from hdrmodel import natural_scene
from hdrtb import Reason
from hdrtb.steps import frame_registers, load_curves, new_job, open_bench, push_accepted, verify

MAX_WIDTH = 256


@cocotb.test()
async def test_narrow_limits(dut):
    """CONFIG reports 256 and a wider frame is refused"""
    bench, monitor, rng, allocator = await open_bench(dut, 1)
    config = await bench.fields("CONFIG")
    assert config["MAX_WIDTH"] == MAX_WIDTH, f"CONFIG.MAX_WIDTH {config['MAX_WIDTH']}"
    await bench.write("CTRL", 0)
    job = new_job(bench, rng, allocator, 16, 8, frame_id=0x6001)
    values = frame_registers(job)
    for width, reason in ((MAX_WIDTH + 2, Reason.WIDTH), (MAX_WIDTH, Reason.ACCEPTED)):
        for name, value in {**values, "FRAME_WIDTH": width,
                            **{f"{s}_STRIDE": 2 * MAX_WIDTH + 16 for s in ("E0", "E1", "E2", "REF", "OUT")}}.items():
            await bench.write(name, value)
        await bench.write("PUSH", 1)
        status = await bench.fields("PUSH_STATUS")
        assert status["REASON"] == reason, f"width {width}: reason {status['REASON']}, expected {int(reason)}"
    assert not monitor.ar


async def run_frames(dut, seed, specs, chained=False):
    bench, monitor, rng, allocator = await open_bench(dut, seed, watchdog=600_000)
    jobs = []
    radiance = None
    for index, spec in enumerate(specs):
        previous = jobs[-1] if chained and jobs else None
        if chained:
            radiance = radiance if radiance is not None else natural_scene(spec["height"], spec["width"], rng)
            spec = dict(spec, radiance=radiance, ref_enable=previous is not None,
                        ref=previous.expected.out if previous else None)
        job = new_job(bench, rng, allocator, frame_id=0x6000 + 0x10 * seed + index,
                      ref_buffer=previous.place.streams["OUT"] if previous else None, **spec)
        jobs.append(job)
    await load_curves(bench, jobs)
    await bench.program_globals(jobs[0].globals_)
    for count, job in enumerate(jobs):
        await push_accepted(bench, job)
        if count % 2:
            await bench.wait_frames(count + 1)
    await bench.wait_frames(len(jobs))
    verify(bench, jobs, every_job=jobs)
    return jobs


@cocotb.test()
async def test_narrow_full_width(dut):
    """Frames of the full 256 pixels wrap the line buffers"""
    await run_frames(dut, 2, [dict(width=256, height=12, exposures=3, ref_enable=True, cfa=0),
                              dict(width=256, height=8, exposures=1, cfa=3)])


@cocotb.test()
async def test_narrow_width_250(dut):
    """Width 250 ends each row on a partial beat with the right mirror inside the last word"""
    await run_frames(dut, 3, [dict(width=250, height=10, exposures=2, ref_enable=True, cfa=1),
                              dict(width=250, height=8, exposures=3, cfa=2)])


@cocotb.test()
async def test_narrow_width_16(dut):
    """The smallest frame mirrors at every edge"""
    await run_frames(dut, 4, [dict(width=16, height=8, exposures=cfa % 3 + 1, ref_enable=cfa % 2 == 0, cfa=cfa)
                              for cfa in range(4)])


@cocotb.test()
async def test_narrow_chained(dut):
    """Full-width frames of one scene, each taking the previous output as its reference"""
    await run_frames(dut, 5, [dict(width=256, height=8, exposures=2, cfa=1)] * 3, chained=True)
