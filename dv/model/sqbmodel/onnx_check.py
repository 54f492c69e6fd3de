"""Independent check of the model with onnxruntime.

The layers that a job ran are rebuilt unfolded from the network's own
+1/-1 weights and batch-norm parameters: float Conv, BatchNormalization,
Sign with 0 taken as +1, MaxPool 2x2; SCORE is Conv, bias and a clip to 16
bits. Binary inputs are +1/-1 floats padded with 0, which is what border
masking computes.

compare(build, network, desc, image, result=None) -> Report
    Runs the model (unless result is given) and onnxruntime, and raises
    Mismatch unless every sum, score and map bit agrees. A bit whose
    pre-activation the model lists as a tie is not compared, and when the
    two disagree on such a bit, later layers are rerun from the model's map.
build_graph(network, indices, input_shape) -> onnx.ModelProto
"""

import dataclasses

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper, numpy_helper

from . import layout
from .model import run_job
from .packer import CONV_PLANE8, SCORE, BatchNorm, INT16_MAX, INT16_MIN

OPSET = 17
IR_VERSION = 8


class Mismatch(AssertionError):
    pass


@dataclasses.dataclass
class Report:
    layers: int = 0
    sums: int = 0
    bits: int = 0
    ties: int = 0
    tie_disagreements: int = 0
    reruns: int = 0


def _batchnorm(layer, thresholds):
    if isinstance(thresholds, BatchNorm):
        return (np.asarray(thresholds.gamma, np.float32), np.asarray(thresholds.beta, np.float32),
                np.asarray(thresholds.mean, np.float32), np.asarray(thresholds.var, np.float32),
                float(thresholds.eps))

    # Raw thresholds become a unit batch norm around the threshold
    values, flips = thresholds
    gamma = np.where(np.asarray(flips) == 1, -1.0, 1.0).astype(np.float32)
    zeros = np.zeros(layer.cout, np.float32)
    return (gamma, zeros, np.asarray(values, np.float32), np.ones(layer.cout, np.float32), 0.0)


def build_graph(network, indices, input_shape):
    entries = network.entries()
    position_of = {network.base + i: i for i in range(len(network.layers))}
    nodes = []
    inits = []
    outputs = []
    source = "input"

    def constant(name, value):
        if name not in {init.name for init in inits}:
            inits.append(numpy_helper.from_array(np.asarray(value, dtype=np.float32), name))
        return name

    for n, index in enumerate(indices):
        layer = entries[index]
        i = position_of[index]
        weights = np.asarray(network.weights[i], dtype=np.float32)
        if layer.opcode == CONV_PLANE8:
            weights = weights.reshape(layer.cout, 1, layer.k, layer.k)
        pad = (layer.k - 1) // 2
        conv = f"conv{n}"
        nodes.append(helper.make_node(
            "Conv", [source, constant(f"w{n}", weights)], [conv],
            kernel_shape=[layer.k, layer.k], pads=[pad] * 4, strides=[layer.s, layer.s]))
        outputs.append(conv)

        if layer.opcode == SCORE:
            bias = np.asarray(network.thresholds[i], np.float32).reshape(1, layer.cout, 1, 1)
            nodes.append(helper.make_node("Add", [conv, constant(f"b{n}", bias)], [f"biased{n}"]))
            low = constant("low", float(INT16_MIN))
            high = constant("high", float(INT16_MAX))
            nodes.append(helper.make_node("Clip", [f"biased{n}", low, high], [f"score{n}"]))
            outputs.append(f"score{n}")
            source = f"score{n}"
            continue

        gamma, beta, mean, var, eps = _batchnorm(layer, network.thresholds[i])
        nodes.append(helper.make_node(
            "BatchNormalization",
            [conv, constant(f"gamma{n}", gamma), constant(f"beta{n}", beta),
             constant(f"mean{n}", mean), constant(f"var{n}", var)],
            [f"bn{n}"], epsilon=eps))
        nodes.append(helper.make_node("Sign", [f"bn{n}"], [f"sign{n}"]))
        zero = constant("zero", 0.0)
        one = constant("one", 1.0)
        nodes.append(helper.make_node("Equal", [f"sign{n}", zero], [f"zero{n}"]))
        nodes.append(helper.make_node("Where", [f"zero{n}", one, f"sign{n}"], [f"act{n}"]))
        outputs.append(f"act{n}")
        if layer.pool:
            nodes.append(helper.make_node("MaxPool", [f"act{n}"], [f"out{n}"],
                                          kernel_shape=[2, 2], strides=[2, 2]))
        else:
            nodes.append(helper.make_node("Identity", [f"act{n}"], [f"out{n}"]))
        outputs.append(f"out{n}")
        source = f"out{n}"

    graph = helper.make_graph(
        nodes, "unfolded",
        [helper.make_tensor_value_info("input", TensorProto.FLOAT, list(input_shape))],
        [helper.make_tensor_value_info(name, TensorProto.FLOAT,
                                        [f"{name}_{axis}" for axis in "nchw"])
         for name in outputs],
        initializer=inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    model.ir_version = IR_VERSION
    onnx.checker.check_model(model)
    return model


def run_graph(network, indices, tensor):
    tensor = np.asarray(tensor, dtype=np.float32)[None]
    model = build_graph(network, indices, tensor.shape)
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    options.log_severity_level = 3
    session = onnxruntime.InferenceSession(model.SerializeToString(), options,
                                           providers=["CPUExecutionProvider"])
    names = [output.name for output in session.get_outputs()]
    values = session.run(names, {"input": tensor})
    return {name: value[0] for name, value in zip(names, values)}


def _fail(run, what, where):
    first = tuple(int(v) for v in np.argwhere(where)[0])
    raise Mismatch(f"layer {run.position} (entry {run.index}): {what} differs at "
                   f"{int(where.sum())} places, first at (channel, y, x) {first}")


def compare(build, network, desc, image, result=None, **job):
    if result is None:
        result = run_job(build, network, desc, image, **job)
    report = Report()
    if not result.layers:
        return report

    first = result.layers[0]
    if first.layer.opcode == CONV_PLANE8:
        tensor = np.asarray(image)[:desc.height, :desc.width][None].astype(np.float32)
    elif isinstance(image, dict):
        bits = layout.unpack_bits(image, first.layer.src, first.layer.cin, desc.height, desc.width,
                                  first.layer.k)
        tensor = bits.astype(np.float32) * 2 - 1
    else:
        bits = np.asarray(image)
        tensor = bits.astype(np.float32) * 2 - 1
    indices = [run.index for run in result.layers]
    outputs = run_graph(network, indices, tensor)
    offset = 0

    for n, run in enumerate(result.layers):
        m = n - offset
        report.layers += 1

        # Sums are exact integers in float32
        conv = outputs[f"conv{m}"]
        if conv.shape != run.sums.shape:
            raise Mismatch(f"layer {n}: shape {conv.shape} against {run.sums.shape}")
        if not np.array_equal(conv.astype(np.int64), run.sums):
            _fail(run, "pre-activation sum", conv.astype(np.int64) != run.sums)
        report.sums += conv.size

        if run.layer.opcode == SCORE:
            score = outputs[f"score{m}"].astype(np.int64)
            if not np.array_equal(score, run.scores):
                _fail(run, "score", score != run.scores)
            unpacked = layout.unpack_scores(run.map, run.layer.dst, run.layer.cout, run.out_h,
                                            run.out_w, run.reader_k)
            if not np.array_equal(unpacked, score):
                _fail(run, "packed score", unpacked != score)
            report.bits += score.size * 16
            continue

        # Threshold bits outside ties
        tie = np.zeros(run.sums.shape, dtype=bool)
        for entry in result.ties:
            if entry.position == n:
                tie[entry.channel, entry.y, entry.x] = True
        act = (outputs[f"act{m}"] > 0).astype(np.uint8)
        differ = act != run.bits
        if np.any(differ & ~tie):
            _fail(run, "threshold bit", differ & ~tie)
        report.ties += int(tie.sum())
        report.tie_disagreements += int((differ & tie).sum())

        # Pooled bits and the packed map, skipping windows with a disputed tie
        out = (outputs[f"out{m}"] > 0).astype(np.uint8)
        disputed = differ & tie
        if run.layer.pool:
            disputed = disputed[:, :2 * run.out_h, :2 * run.out_w]
            disputed = disputed.reshape(disputed.shape[0], run.out_h, 2, run.out_w, 2).any(
                axis=(2, 4))
        unpacked = layout.unpack_bits(run.map, run.layer.dst, run.layer.cout, run.out_h,
                                      run.out_w, run.reader_k)
        if not np.array_equal(unpacked, run.pooled):
            _fail(run, "packed map", unpacked != run.pooled)
        if np.any((out != run.pooled) & ~disputed):
            _fail(run, "output bit", (out != run.pooled) & ~disputed)
        report.bits += out.size

        # Continue from the model's map once a tie has been settled differently
        if np.any(disputed) and n + 1 < len(result.layers):
            outputs = run_graph(network, indices[n + 1:], run.pooled.astype(np.float32) * 2 - 1)
            offset = n + 1
            report.reruns += 1
    return report
