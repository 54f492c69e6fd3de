# Encoder model test setup

import pathlib
import sys

ENC_DIR = pathlib.Path(__file__).resolve().parents[1]
if str(ENC_DIR) not in sys.path:
    sys.path.insert(0, str(ENC_DIR))
