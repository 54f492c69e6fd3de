# HDR block reference model

from .curves import (bank_words, gamma_tone, ghost_curve, knot_inputs, log_tone, motion_curve, sigma_pair,
                     smooth_weight, tone_inputs, typical_curves)
from .model import (RECIP, STATS_BYTES, Curves, Frame, Globals, Result, channel_map, curve_interp, curve_num,
                    run_frame, segment_starts, tone_map, tone_segment, window_taps)
from .scenes import expose, expose_set, hdr_ramp, natural_scene, random_raw, shifted

__all__ = [
    "bank_words", "gamma_tone", "ghost_curve", "knot_inputs", "log_tone", "motion_curve", "sigma_pair",
    "smooth_weight", "tone_inputs", "typical_curves",
    "RECIP", "STATS_BYTES", "Curves", "Frame", "Globals", "Result", "channel_map", "curve_interp", "curve_num",
    "run_frame", "segment_starts", "tone_map", "tone_segment", "window_taps",
    "expose", "expose_set", "hdr_ramp", "natural_scene", "random_raw", "shifted",
]
