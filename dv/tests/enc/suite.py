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
