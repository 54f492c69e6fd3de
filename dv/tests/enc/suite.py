"""Encoder block regression entries"""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def checkers(*units):
    """Checker and bind files of the named units"""
    folder = ROOT / "dv" / "tests" / "enc" / "checkers"
    files = sorted(f for unit in units for f in folder.glob(f"sqb_enc_{unit}_*.sv"))
    return [str(f.relative_to(ROOT)) for f in files]


def unit(name, top):
    """A unit testbench entry, built from the unit's own file list"""
    return {
        "name": f"enc_{name}",
        "block": "enc",
        "tests": f"dv/tests/enc/unit/{name}/test_{name}.py",
        "top": top,
        "filelists": ["rtl/enc/enc.f", f"rtl/enc/{name}.f", "rtl/macro_models.f"],
        "sources": checkers(name) + [f"dv/tests/enc/unit/{name}/{top}.sv"],
    }


ENC_SUITE = [
    {
        "name": "enc_model",
        "block": "enc",
        "kind": "pytest",
        "tests": "dv/tests/enc/model",
    },
    # Transform unit, entropy coder and stream writer, each alone, and the coder and writer together
    {**unit("tq", "sqb_enc_tq_tb"), "random_init": "sqb_enc_tq"},
    {**unit("cavlc", "sqb_enc_cavlc_tb"), "random_init": "sqb_enc_cavlc_tb"},
    {**unit("stream", "sqb_enc_stream_tb"), "random_init": "sqb_enc_stream_tb"},
    {
        **unit("entropy", "sqb_enc_entropy_tb"),
        "filelists": ["rtl/enc/enc.f", "dv/tests/enc/unit/entropy/entropy_tb.f", "rtl/macro_models.f"],
        "sources": checkers("cavlc", "stream") + ["dv/tests/enc/unit/entropy/sqb_enc_entropy_tb.sv"],
    },
    {
        "name": "enc_cavlc_writer",
        "block": "enc",
        "kind": "pytest",
        "tests": "dv/tests/enc/unit/cavlc/test_cavlc_ref.py",
    },
]

# Top-level tests: per-landing frames stay at 64x48 or below, larger frames run in the long tier
TOP_FILES = ["rtl/sqb_enc_default.f", "rtl/macro_models.f"]
TOP_CHECKERS = ["dv/checkers/sqb_ram_fifo_chk.sv", "dv/checkers/sqb_ram_fifo_bind.sv",
                "dv/checkers/sqb_frame_queue_chk.sv", "dv/checkers/sqb_frame_queue_bind.sv"]


def top_checkers():
    """Every encoder checker and bind file, and the RAM FIFO and frame queue checkers"""
    folder = ROOT / "dv" / "tests" / "enc" / "checkers"
    return sorted(str(f.relative_to(ROOT)) for f in folder.glob("sqb_enc_*.sv")) + TOP_CHECKERS


def top(name, **options):
    entry = {
        "name": f"enc_top_{name}",
        "block": "enc",
        "tests": f"dv/tests/enc/test_{name}.py",
        "top": "sqb_enc_top",
        "filelists": TOP_FILES,
        "sources": top_checkers(),
        "random_init": "sqb_enc_top",
    }
    entry.update(options)
    return entry


ENC_SUITE += [
    top("frames"),
    top("host"),
    top("errors"),
    top("perf"),
    top("narrow", filelists=["rtl/sqb_enc_narrow.f", "rtl/macro_models.f"]),
    dict(top("frames", env=["ENC_LONG=1", "COCOTB_TEST_FILTER=test_long_"], tier="long", timeout=7200),
         name="enc_top_frames_long"),
]

# Full-size frames, quality scenes and cycle-placed requests run on Verilator, which takes less CPU time
# per cycle on these frames. The entries share one Verilator model, since their sources match.
ENC_SUITE += [
    dict(top("perf", env=["ENC_FULL_SIZE=1", "COCOTB_TEST_FILTER=test_throughput_(i|p)_frame$"], sim="verilator",
             timeout=3600), name="enc_top_perf_frames"),
    dict(top("perf", env=["ENC_LONG=1", "COCOTB_TEST_FILTER=test_throughput_p_frame_1080p"], sim="verilator",
             tier="long", timeout=7200), name="enc_top_perf_1080p"),
    top("quality", sim="verilator"),
    top("meet", sim="verilator"),
]


# Motion compensation with the reference window, and intra prediction, each with its units' checkers
MC = {
    "name": "enc_mc",
    "block": "enc",
    "tests": "dv/tests/enc/unit/mc/test_mc.py",
    "top": "sqb_enc_mc_tb",
    "filelists": ["rtl/enc/enc.f", "rtl/enc/refwin.f", "rtl/enc/mc.f", "rtl/macro_models.f"],
    "sources": checkers("fetch", "refwin", "mc") + ["dv/tests/enc/unit/mc/sqb_enc_mc_tb.sv"],
    "random_init": "sqb_enc_mc_tb",
}

ENC_SUITE += [
    MC,
    dict(MC, name="enc_mc_narrow", defines=["SQB_ENC_MAX_WIDTH=256"]),
    {**unit("intra", "sqb_enc_intra_tb"), "random_init": "sqb_enc_intra_tb"},
]

# Cases that the coverage plan names: abort and push timing at the top, overflow with a full stream buffer
ENC_SUITE += [
    top("cover"),
    dict(unit("stream", "sqb_enc_stream_tb"), name="enc_stream_cover", random_init="sqb_enc_stream_tb",
         tests="dv/tests/enc/unit/stream/test_stream_cover.py"),
]
