"""Reference model of the Snoqualmie-BNN engine.

Import from dv/model (``import sqbmodel``) or from dv (``import model.sqbmodel``).

    from sqbmodel import Build, Layer, Network, Descriptor, run_job
    build = Build(lanes=16, vec_bits=256, spad_depth=4096)
    net = gen.reference_detector(rng, build)
    result = run_job(build, net, Descriptor(width=64, height=36), frame)

Modules: packer (entries, descriptors, weights, thresholds, placement),
layout (bank addresses), model (run_job and events), gen (random networks
and frames, reference detector), onnx_check (comparison with onnxruntime).
"""

from . import gen, layout, model, packer
from .layout import pitch
from .model import (CAND_CAP, FrameState, ModelError, Programmed, Result, decode_event,
                    event_aborted, event_done, event_error, event_rejected, program, run_job)
from .packer import (CONV_BIN, CONV_PLANE8, SCORE, BatchNorm, Build, Descriptor, Layer, Network,
                     assign_weights, fold, pack_entry, pack_layer_weights, pack_table,
                     pack_thresholds, pack_weights, place_frame, place_map, table_writes,
                     threshold_writes, unpack_entry)
