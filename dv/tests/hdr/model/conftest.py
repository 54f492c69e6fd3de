# HDR model test setup

import pathlib
import sys

HDR_DIR = pathlib.Path(__file__).resolve().parents[1]
if str(HDR_DIR) not in sys.path:
    sys.path.insert(0, str(HDR_DIR))
