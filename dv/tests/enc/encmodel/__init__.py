# Transaction-level model of the encoder block

from .bitstream import BitWriter, emulation_prevention, se_bits, se_code, ue_bits, ue_code, write_pps, write_sps
from .encoder import (FLAG_CANDIDATE, FLAG_FORCE_INTRA, I4X4, I16X16, I_FRAME, I_PCM, IDR, P_FRAME, P_L0_16X16,
                      P_SKIP, SIDE_RECORD, DoneRecord, EncodedFrame, FrameRegisters, MacroblockDecision, encode_frame,
                      pack_side, side_records, unpack_side)
