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
    {
        "name": "array",
        "tests": "dv/tests/unit/array/test_array.py",
        "top": "sqb_array_tb",
        "filelists": ["rtl/common.f", "rtl/array/array.f"],
        "sources": ["dv/checkers/sqb_array_chk.sv", "dv/checkers/sqb_array_bind.sv",
                    "dv/tests/unit/array/sqb_array_tb.sv"],
    },
    {
        "name": "post",
        "tests": "dv/tests/unit/post/test_post.py",
        "top": "sqb_post_tb",
        "filelists": ["rtl/common.f", "rtl/macro_models.f", "rtl/post/post.f"],
        "sources": ["dv/checkers/sqb_post_chk.sv", "dv/checkers/sqb_post_bind.sv",
                    "dv/tests/unit/post/sqb_post_tb.sv"],
    },
    {
        "name": "spad",
        "tests": "dv/tests/unit/spad/test_spad.py",
        "top": "sqb_spad_tb",
        "filelists": ["rtl/common.f", "rtl/macro_models.f", "rtl/spad/spad.f"],
        "sources": ["dv/checkers/sqb_spad_chk.sv", "dv/checkers/sqb_spad_bind.sv",
                    "dv/tests/unit/spad/sqb_spad_tb.sv"],
    },
]
