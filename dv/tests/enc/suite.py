"""Encoder block regression entries"""

ENC_SUITE = [
    {
        "name": "enc_model",
        "block": "enc",
        "kind": "pytest",
        "tests": "dv/tests/enc/model",
    },
]
