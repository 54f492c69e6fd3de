"""Encoder block regression entries"""

ENC_SUITE = [
    {
        "name": "enc_model",
        "block": "enc",
        "kind": "pytest",
        "tests": "dv/tests/enc/model",
    },
]

# Top-level tests: per-landing frames stay at 64x48 or below, larger frames run in the long tier
TOP_FILES = ["rtl/sqb_enc_default.f", "rtl/macro_models.f"]
TOP_CHECKERS = ["dv/checkers/sqb_ram_fifo_chk.sv", "dv/checkers/sqb_ram_fifo_bind.sv"]


def top_checkers():
    """Every encoder checker and bind file, and the RAM FIFO checker"""
    from pathlib import Path

    root = Path(__file__).resolve().parents[3]
    folder = root / "dv" / "tests" / "enc" / "checkers"
    return sorted(str(f.relative_to(root)) for f in folder.glob("sqb_enc_*.sv")) + TOP_CHECKERS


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
    dict(top("perf", env=["ENC_LONG=1", "COCOTB_TEST_FILTER=test_throughput_"], tier="long", timeout=7200),
         name="enc_top_perf_long"),
    dict(top("frames", env=["ENC_LONG=1", "COCOTB_TEST_FILTER=test_long_"], tier="long", timeout=7200),
         name="enc_top_frames_long"),
]
