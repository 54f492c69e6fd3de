# Model test setup

import pathlib
import sys

import numpy as np
import pytest

MODEL_DIR = pathlib.Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))


@pytest.fixture
def rng(request):
    # Seed each test from its own name so a failure reproduces alone
    seed = sum(ord(ch) * (i + 1) for i, ch in enumerate(request.node.name)) % (1 << 32)
    return np.random.default_rng(seed)
