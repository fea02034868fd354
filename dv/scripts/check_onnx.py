#!/usr/bin/env python3
"""Second check of the reference model's convolutions and matrix multiplies with onnxruntime."""

import argparse
import glob
import os
import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper

OPSET = 21


def load(prefix, name):
    return np.load(prefix + name + ".npy")


def run(graph, feeds):
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    onnx.checker.check_model(model)
    session = onnxruntime.InferenceSession(model.SerializeToString(),
                                           providers=["CPUExecutionProvider"])
    return session.run(None, feeds)[0]


def scalar(name, value, kind):
    return helper.make_tensor(name, kind, [], [value])


# fields of geometry.npy
OPCODE, STRIDE_H, STRIDE_W, DIL_H, DIL_W, PAD_TOP, PAD_LEFT, PAD_VALUE, ZERO_POINT, RELU, \
    CLIP_MIN, CLIP_MAX, TAPS, INT4, KERNEL_H, KERNEL_W, CODEBOOK = range(17)


def decode_codebook(prefix, kernel_h, kernel_w, in_c, out_c):
    """Weights of a codebook layer as kernel_h x kernel_w x in_c x out_c, decoded from the bytes at
    wgt_base: 32-output by 16-input blocks of 4-bit or 2-bit indices, field n = 32r + c of a block
    low bits first."""
    field = int(load(prefix, "geometry")[CODEBOOK])
    codebook = load(prefix, "codebook").astype(np.int8)
    packed = load(prefix, "packed").astype(np.uint8)
    bits = {1: 4, 2: 2}[field]
    taps = kernel_h * kernel_w
    input_blocks = -(-in_c // 16)
    output_groups = -(-out_c // 32)
    block_bytes = 512 * bits // 8
    assert packed.size == output_groups * input_blocks * taps * block_bytes, "packed weights of the wrong size"

    shifts = np.arange(0, 8, bits, dtype=np.uint8)
    fields = (packed[:, np.newaxis] >> shifts) & ((1 << bits) - 1)
    indices = fields.reshape(output_groups, input_blocks, taps, 16, 32)
    # to taps x input channels x output channels
    indices = indices.transpose(2, 1, 3, 0, 4).reshape(taps, input_blocks * 16, output_groups * 32)
    weights = codebook[indices]
    padding = np.ones(weights.shape, dtype=bool)
    padding[:, :in_c, :out_c] = False
    if np.any(weights[padding] != 0):
        raise ValueError("padding weights select a nonzero codebook entry")
    return weights[:, :in_c, :out_c].reshape(kernel_h, kernel_w, in_c, out_c)


def layer_weights(prefix, in_c, out_c):
    """The model's weights, or for a codebook layer the weights decoded here, and a note on how the
    two compare."""
    w = load(prefix, "weights")
    geometry = load(prefix, "geometry")
    if len(geometry) <= CODEBOOK or int(geometry[CODEBOOK]) == 0:
        return w, ""
    decoded = decode_codebook(prefix, int(geometry[KERNEL_H]), int(geometry[KERNEL_W]), in_c, out_c)
    if decoded.shape != w.shape or np.any(decoded != w):
        raise ValueError("decoded weights differ from the model's in %d places"
                         % np.count_nonzero(decoded != w.reshape(decoded.shape)))
    return decoded, ", %d-bit codebook decoded here" % {1: 4, 2: 2}[int(geometry[CODEBOOK])]


def convolution(prefix):
    x = load(prefix, "input")
    parameters = load(prefix, "parameters")
    geometry = [int(value) for value in load(prefix, "geometry")]
    expected = load(prefix, "output")
    stride_h, stride_w, dil_h, dil_w = geometry[STRIDE_H:DIL_W + 1]
    pad_top, pad_left, pad_value, zero_point = geometry[PAD_TOP:ZERO_POINT + 1]
    assert geometry[RELU] == 0 and geometry[CLIP_MIN] == -128 and geometry[CLIP_MAX] == 127
    in_h, in_w, in_c = x.shape
    out_h, out_w, out_c = expected.shape
    w, note = layer_weights(prefix, in_c, out_c)
    kernel_h, kernel_w, _, _ = w.shape

    # padding below and right is whatever the output size implies
    bottom = max(0, (out_h - 1) * stride_h + dil_h * (kernel_h - 1) + 1 - in_h - pad_top)
    right = max(0, (out_w - 1) * stride_w + dil_w * (kernel_w - 1) + 1 - in_w - pad_left)

    # the pad value becomes the input zero point, and its products move into the bias
    bias = parameters[:, 0].astype(np.int64) + pad_value * w.astype(np.int64).sum(axis=(0, 1, 2))
    scale = (parameters[:, 1].astype(np.float64) / 2.0 ** parameters[:, 2]).astype(np.float32)

    initializers = [
        scalar("x_scale", 1.0, TensorProto.FLOAT),
        scalar("x_zero", pad_value, TensorProto.INT8),
        helper.make_tensor("w", TensorProto.INT8, [out_c, in_c, kernel_h, kernel_w],
                           w.transpose(3, 2, 0, 1).flatten().tolist()),
        helper.make_tensor("w_scale", TensorProto.FLOAT, [out_c], scale.tolist()),
        helper.make_tensor("w_zero", TensorProto.INT8, [out_c], [0] * out_c),
        scalar("y_scale", 1.0, TensorProto.FLOAT),
        scalar("y_zero", zero_point, TensorProto.INT8),
        helper.make_tensor("bias", TensorProto.INT32, [out_c], bias.astype(np.int32).tolist()),
    ]
    node = helper.make_node(
        "QLinearConv",
        ["x", "x_scale", "x_zero", "w", "w_scale", "w_zero", "y_scale", "y_zero", "bias"], ["y"],
        strides=[stride_h, stride_w], dilations=[dil_h, dil_w],
        pads=[pad_top, pad_left, bottom, right])
    graph = helper.make_graph(
        [node], "conv",
        [helper.make_tensor_value_info("x", TensorProto.INT8, [1, in_c, in_h, in_w])],
        [helper.make_tensor_value_info("y", TensorProto.INT8, [1, out_c, None, None])], initializers)
    result = run(graph, {"x": x.transpose(2, 0, 1)[np.newaxis]})
    return result[0].transpose(1, 2, 0)[:out_h, :out_w, :], expected, note


def matmul(prefix):
    x = load(prefix, "input")
    parameters = load(prefix, "parameters")
    geometry = load(prefix, "geometry")
    expected = load(prefix, "output")
    zero_point = int(geometry[ZERO_POINT])
    assert np.all(parameters[:, 0] == 0)
    assert np.all(parameters[:, 1:] == parameters[0, 1:])
    a = x.reshape(-1, x.shape[-1])
    w, note = layer_weights(prefix, a.shape[1], expected.shape[-1])
    b = w.reshape(w.shape[-2], w.shape[-1])
    scale = float(parameters[0, 1]) / 2.0 ** int(parameters[0, 2])
    initializers = [
        scalar("a_scale", 1.0, TensorProto.FLOAT),
        scalar("a_zero", 0, TensorProto.INT8),
        helper.make_tensor("b", TensorProto.INT8, list(b.shape), b.flatten().tolist()),
        scalar("b_scale", scale, TensorProto.FLOAT),
        scalar("b_zero", 0, TensorProto.INT8),
        scalar("y_scale", 1.0, TensorProto.FLOAT),
        scalar("y_zero", zero_point, TensorProto.INT8),
    ]
    node = helper.make_node(
        "QLinearMatMul",
        ["a", "a_scale", "a_zero", "b", "b_scale", "b_zero", "y_scale", "y_zero"], ["y"])
    graph = helper.make_graph(
        [node], "matmul", [helper.make_tensor_value_info("a", TensorProto.INT8, list(a.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT8, [a.shape[0], b.shape[1]])],
        initializers)
    return run(graph, {"a": a}), expected.reshape(a.shape[0], -1), note


def check_folder(folder):
    """Prints one line per case and returns the counts passed and failed."""
    passed = failed = 0
    cases = sorted(glob.glob(os.path.join(folder, "conv*_input.npy")) +
                   glob.glob(os.path.join(folder, "matmul*_input.npy")))
    for path in cases:
        prefix = path[:-len("input.npy")]
        name = os.path.basename(prefix).rstrip("_")
        check = matmul if name.startswith("matmul") else convolution
        try:
            reference, expected, note = check(prefix)
        except (ValueError, AssertionError, OSError) as error:
            print("FAIL %s: %s" % (name, error))
            failed += 1
            continue
        difference = np.abs(reference.astype(np.int32) - expected.astype(np.int32))
        worst = int(difference.max())
        off = int(np.count_nonzero(difference))
        status = "PASS" if worst <= 1 else "FAIL"
        print("%s %s: %d values, %d differ by one LSB, largest difference %d%s"
              % (status, name, difference.size, off, worst, note))
        if worst <= 1:
            passed += 1
        else:
            failed += 1
    if not cases:
        print("FAIL onnx: no vectors in %s" % folder)
        failed += 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    arguments = parser.parse_args()
    passed, failed = check_folder(arguments.folder)
    print("onnx: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
