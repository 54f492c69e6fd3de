"""Regression suite: every cocotb module and pytest folder with how to build it"""

DEFAULT = ["rtl/sqb_default.f", "rtl/macro_models.f"]

SUITE = [
    {
        "name": "model",
        "kind": "pytest",
        "tests": "dv/tests/model",
    },
    {
        "name": "fifo",
        "tests": "dv/tests/unit/common/test_fifo.py",
        "top": "sqb_fifo",
        "filelists": ["rtl/common.f"],
    },
]
