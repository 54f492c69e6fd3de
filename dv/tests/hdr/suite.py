"""HDR block regression entries"""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HDR = ["rtl/sqb_hdr_default.f", "rtl/macro_models.f"]
NARROW = ["rtl/sqb_hdr_narrow.f", "rtl/macro_models.f"]

# Bound to every sqb_ram_fifo, which the DMA buffers use
RAM_FIFO_CHECKERS = ["dv/checkers/sqb_ram_fifo_chk.sv", "dv/checkers/sqb_ram_fifo_bind.sv"]

# Bound to the frame queue of the register block
FRAME_QUEUE_CHECKERS = ["dv/checkers/sqb_frame_queue_chk.sv", "dv/checkers/sqb_frame_queue_bind.sv"]


def checkers(*units):
    """Checker and bind files of the named units, or of every unit"""
    folder = ROOT / "dv" / "tests" / "hdr" / "checkers"
    files = sorted(folder.glob("sqb_hdr_*.sv"))
    if units:
        files = [f for f in files if any(f.name.startswith(f"sqb_hdr_{unit}_") for unit in units)]
    return [str(f.relative_to(ROOT)) for f in files]


def unit(name, top, extra=()):
    """A unit testbench entry"""
    return {
        "name": f"hdr_{name}",
        "block": "hdr",
        "tests": f"dv/tests/hdr/unit/{name}/test_{name}.py",
        "top": top,
        "filelists": HDR,
        "sources": checkers(name) + [f"dv/tests/hdr/unit/{name}/{top}.sv", *extra],
    }


def top(name, filelists=HDR, **options):
    """A top-level entry"""
    entry = {
        "name": f"hdr_top_{name}",
        "block": "hdr",
        "tests": f"dv/tests/hdr/test_{name}.py",
        "top": "sqb_hdr_top",
        "filelists": filelists,
        "sources": checkers() + RAM_FIFO_CHECKERS + FRAME_QUEUE_CHECKERS,
        "random_init": "sqb_hdr_top",
    }
    entry.update(options)
    return entry


WINDOW = dict(unit("window", "sqb_hdr_window_tb", extra=checkers("denoise")),
              random_init="sqb_hdr_window_tb")

HDR_SUITE = [
    # Frame control builds alone, with the package and the interfaces it uses
    dict(unit("ctrl", "sqb_hdr_ctrl_tb"), filelists=["dv/tests/hdr/unit/ctrl/ctrl_tb.f"]),
    dict(unit("ctrl", "sqb_hdr_ctrl_tb"), name="hdr_ctrl_narrow",
         filelists=["dv/tests/hdr/unit/ctrl/ctrl_tb.f"], defines=["SQB_HDR_MAX_WIDTH=256"],
         env=["SQB_HDR_MAX_WIDTH=256", "COCOTB_TEST_FILTER=test_frame_sizes|test_credit_gating|"
              "test_full_rate|test_abort|test_random"]),
    {
        "name": "hdr_model",
        "block": "hdr",
        "kind": "pytest",
        "tests": "dv/tests/hdr/model",
    },
    # The host port builds alone, so its testbench needs none of the other units
    {
        **unit("host", "sqb_hdr_host_tb", extra=FRAME_QUEUE_CHECKERS),
        "filelists": ["dv/tests/hdr/unit/host/host_tb.f"],
        "random_init": "sqb_hdr_regs",
    },
    {
        **unit("host", "sqb_hdr_host_tb", extra=FRAME_QUEUE_CHECKERS),
        "name": "hdr_host_narrow",
        "filelists": ["dv/tests/hdr/unit/host/host_tb.f"],
        "defines": ["SQB_HDR_MAX_WIDTH=256"],
        "env": ["HDR_MAX_WIDTH=256"],
        "random_init": "sqb_hdr_regs",
    },
    # The DMA bench builds from its own list of the DMA units, the package and their interfaces
    {
        **unit("dma", "sqb_hdr_dma_tb", extra=RAM_FIFO_CHECKERS),
        "filelists": ["dv/tests/hdr/unit/dma/dma_tb.f", "rtl/macro_models.f"],
        "random_init": "sqb_hdr_dma_tb",
    },
    {
        **unit("dma", "sqb_hdr_dma_tb", extra=RAM_FIFO_CHECKERS),
        "name": "hdr_dma_narrow",
        "filelists": ["dv/tests/hdr/unit/dma/dma_tb.f", "rtl/macro_models.f"],
        "defines": ["SQB_HDR_MAX_WIDTH=256"],
        "env": ["HDR_MAX_WIDTH=256"],
        "random_init": "sqb_hdr_dma_tb",
    },
    dict(unit("merge", "sqb_hdr_merge_tb", extra=checkers("tone")),
         filelists=["dv/tests/hdr/unit/merge/merge_tb.f"]),
    dict(unit("stats", "sqb_hdr_stats_tb"), filelists=["dv/tests/hdr/unit/stats/stats_tb.f"]),
    dict(unit("stats", "sqb_hdr_stats_tb"), name="hdr_stats_narrow",
         filelists=["dv/tests/hdr/unit/stats/stats_tb.f"], defines=["SQB_HDR_MAX_WIDTH=256"]),
    WINDOW,
    dict(WINDOW, name="hdr_window_narrow", filelists=NARROW),
    top("frames"),
    top("host"),
    top("errors"),
    top("perf"),
    top("narrow", filelists=NARROW),
    # One full-size frame takes too long for the per-landing run
    dict(top("perf", env=["HDR_LONG=1"], tier="long", sim="verilator", timeout=7200), name="hdr_top_perf_long"),
    top("plan"),
]
