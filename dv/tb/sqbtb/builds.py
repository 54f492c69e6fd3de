# Build parameters of the file lists

import os

BUILDS = {
    "default": {"LANES": 16, "VEC_WORDS": 8, "SPAD_DEPTH": 4096},
    "lanes8": {"LANES": 8, "VEC_WORDS": 8, "SPAD_DEPTH": 4096},
    "lanes32": {"LANES": 32, "VEC_WORDS": 8, "SPAD_DEPTH": 4096},
    "vec128": {"LANES": 16, "VEC_WORDS": 4, "SPAD_DEPTH": 4096},
    "spadq": {"LANES": 16, "VEC_WORDS": 8, "SPAD_DEPTH": 1024},
}


def build_name():
    return os.environ.get("SQB_BUILD", "default")


def expected_build():
    return dict(BUILDS[build_name()])


def model_build():
    """Build parameters in the model's terms."""
    from sqbmodel.packer import Build
    params = BUILDS[build_name()]
    return Build(lanes=params["LANES"], vec_bits=32 * params["VEC_WORDS"],
                 spad_depth=params["SPAD_DEPTH"])
