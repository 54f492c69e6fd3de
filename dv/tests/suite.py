"""Regression suite: every cocotb module and pytest folder with how to build it"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from enc.suite import ENC_SUITE  # noqa: E402
from hdr.suite import HDR_SUITE  # noqa: E402

DEFAULT = ["rtl/sqb_default.f", "rtl/macro_models.f"]

# Bound to every sqb_ram_fifo of the design under test
RAM_FIFO_CHECKERS = ["dv/checkers/sqb_ram_fifo_chk.sv", "dv/checkers/sqb_ram_fifo_bind.sv"]

# Shapes of the RAM FIFO unit test: the luma beat buffer, the packer queue, each with and without
# the bypass, and a depth just below a power of two, whose count cannot reach DEPTH + 3 and whose
# pointers wrap at a compare. All of them map onto register files, as every instance in the builds does.
RAM_FIFO_SHAPES = [
    ("spad", 128, 64, 0),
    ("spad_bypass", 128, 64, 1),
    ("post", 308, 32, 1),
    ("post_no_bypass", 308, 32, 0),
    ("capped", 72, 31, 1),
]

CHECKERS = [f"dv/checkers/sqb_{unit}_{kind}.sv"
            for unit in ("host", "seq", "dma", "wbuf", "spad", "array", "post")
            for kind in ("chk", "bind")] + [
    f"dv/checkers/sqb_{unit}_cov.sv" for unit in ("top", "host", "seq", "dma", "array", "post")
] + ["dv/checkers/sqb_cover_bind.sv"] + RAM_FIFO_CHECKERS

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
] + [
    {
        "name": f"ram_fifo_{name}",
        "tests": "dv/tests/unit/common/test_ram_fifo.py",
        "top": "sqb_ram_fifo_tb",
        "filelists": ["rtl/common.f", "rtl/macro_models.f"],
        "sources": RAM_FIFO_CHECKERS + ["dv/tests/unit/common/sqb_ram_fifo_tb.sv"],
        "defines": [f"SQB_FIFO_WIDTH={width}", f"SQB_FIFO_DEPTH={depth}", f"SQB_FIFO_BYPASS={bypass}"],
    }
    for name, width, depth, bypass in RAM_FIFO_SHAPES
] + [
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
        "sources": ["dv/checkers/sqb_post_chk.sv", "dv/checkers/sqb_post_bind.sv", *RAM_FIFO_CHECKERS,
                    "dv/tests/unit/post/sqb_post_tb.sv"],
    },
    {
        "name": "spad",
        "tests": "dv/tests/unit/spad/test_spad.py",
        "top": "sqb_spad_tb",
        "filelists": ["rtl/common.f", "rtl/macro_models.f", "rtl/spad/spad.f"],
        "sources": ["dv/checkers/sqb_spad_chk.sv", "dv/checkers/sqb_spad_bind.sv", *RAM_FIFO_CHECKERS,
                    "dv/tests/unit/spad/sqb_spad_tb.sv"],
    },
    {
        "name": "top_host",
        "tests": "dv/tests/top/test_host.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_guards",
        "tests": "dv/tests/top/test_guards.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_meet",
        "tests": "dv/tests/top/test_meet.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_compute",
        "tests": "dv/tests/top/test_compute.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_extent",
        "tests": "dv/tests/top/test_extent.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_corners",
        "tests": "dv/tests/top/test_corners.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_plan",
        "tests": "dv/tests/top/test_plan.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_firmware",
        "tests": "dv/tests/top/test_firmware.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_drain",
        "tests": "dv/tests/top/test_drain.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_flush",
        "tests": "dv/tests/top/test_flush.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
        "env": [r"COCOTB_TEST_FILTER=\.(teardown|weight_error)_in_last_group"],
    },
    # The held weight error sweep runs on its own, so that each entry stays under four minutes
    {
        "name": "top_flush_delayed",
        "tests": "dv/tests/top/test_flush.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
        "env": ["COCOTB_TEST_FILTER=delayed_weight_error_in_last_group"],
    },
    {
        "name": "top_gate",
        "tests": "dv/tests/top/test_gate.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "random_init": "sqb_top",
    },
    {
        "name": "top_perf",
        "tests": "dv/tests/top/test_perf.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
    },
    {
        "name": "top_mac",
        "tests": "dv/tests/top/test_perf.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "env": ["SQB_LONG=1", "COCOTB_TEST_FILTER=mac_efficiency_3x3_256"],
    },
    {
        "name": "seq",
        "tests": "dv/tests/unit/seq/test_seq.py",
        "top": "sqb_seq_tb",
        "filelists": ["dv/tests/unit/seq/seq_tb.f"],
    },
    {
        "name": "dma",
        "tests": "dv/tests/unit/dma/test_dma.py",
        "top": "sqb_dma_tb",
        "filelists": ["rtl/common.f", "rtl/dma/dma.f"],
        "sources": ["dv/checkers/sqb_dma_chk.sv", "dv/checkers/sqb_dma_bind.sv",
                    "dv/tests/unit/dma/sqb_dma_tb.sv"],
    },
    {
        "name": "wbuf",
        "tests": "dv/tests/unit/wbuf/test_wbuf.py",
        "top": "sqb_wbuf_tb",
        "filelists": ["rtl/common.f", "rtl/macro_models.f", "rtl/wbuf/wbuf.f"],
        "sources": ["dv/checkers/sqb_wbuf_chk.sv", "dv/checkers/sqb_wbuf_bind.sv",
                    "dv/tests/unit/wbuf/sqb_wbuf_tb.sv"],
    },
    {
        "name": "host",
        "tests": "dv/tests/unit/host/test_host.py",
        "top": "sqb_host_tb",
        "filelists": ["dv/tests/unit/host/host_tb.f"],
        "random_init": "sqb_host",
    },
    # Run the pyramid on Verilator. The default simulator took more than three times
    # as long over the first full-size scale and cannot finish within the time limit.
    {
        "name": "top_frame",
        "tests": "dv/tests/top/test_frame.py",
        "top": "sqb_top",
        "filelists": DEFAULT,
        "sources": CHECKERS,
        "env": ["SQB_LONG=1"],
        "tier": "long",
        "sim": "verilator",
        "timeout": 7200,
    },
    # Run both bank-fit cases at the limit of the quarter-depth build, whose map has a quarter of
    # the pixels of the default build's and takes a quarter of the time
    {
        "name": "top_bankfit",
        "tests": "dv/tests/top/test_corners.py",
        "top": "sqb_top",
        "filelists": ["rtl/sqb_spadq.f", "rtl/macro_models.f"],
        "sources": CHECKERS,
        "env": ["SQB_BUILD=spadq", "SQB_LONG=1", "COCOTB_TEST_FILTER=bank_fit_"],
    },
] + [
    {
        "name": f"top_builds_{build}",
        "tests": "dv/tests/top/test_builds.py",
        "top": "sqb_top",
        "filelists": [f"rtl/sqb_{build}.f", "rtl/macro_models.f"],
        "sources": CHECKERS,
        "env": [f"SQB_BUILD={build}"],
    }
    for build in ("lanes8", "lanes32", "vec128", "spadq")
]

for _entry in SUITE:
    _entry.setdefault("block", "bnn")
SUITE += HDR_SUITE
SUITE += ENC_SUITE
