"""Encoder block regression entries"""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def checkers(unit):
    """Checker and bind files of one unit"""
    folder = ROOT / "dv" / "tests" / "enc" / "checkers"
    return [str(f.relative_to(ROOT)) for f in sorted(folder.glob(f"sqb_enc_{unit}_*.sv"))]


ENC_SUITE = [
    # The transform unit builds alone from its own list
    {
        "name": "enc_tq",
        "block": "enc",
        "tests": "dv/tests/enc/unit/tq/test_tq.py",
        "top": "sqb_enc_tq_tb",
        "filelists": ["rtl/enc/enc.f", "rtl/enc/tq.f", "rtl/macro_models.f"],
        "sources": checkers("tq") + ["dv/tests/enc/unit/tq/sqb_enc_tq_tb.sv"],
        "random_init": "sqb_enc_tq",
    },
]
