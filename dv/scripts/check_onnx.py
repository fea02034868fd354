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


def convolution(prefix):
    x = load(prefix, "input")
    w = load(prefix, "weights")
    parameters = load(prefix, "parameters")
    geometry = load(prefix, "geometry")
    expected = load(prefix, "output")
    (_, stride_h, stride_w, dil_h, dil_w, pad_top, pad_left, pad_value, zero_point,
     relu, clip_min, clip_max, _, _) = [int(value) for value in geometry]
    assert relu == 0 and clip_min == -128 and clip_max == 127
    in_h, in_w, in_c = x.shape
    kernel_h, kernel_w, _, out_c = w.shape
    out_h, out_w, _ = expected.shape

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
    return result[0].transpose(1, 2, 0)[:out_h, :out_w, :], expected


def matmul(prefix):
    x = load(prefix, "input")
    w = load(prefix, "weights")
    parameters = load(prefix, "parameters")
    geometry = load(prefix, "geometry")
    expected = load(prefix, "output")
    zero_point = int(geometry[8])
    assert np.all(parameters[:, 0] == 0)
    assert np.all(parameters[:, 1:] == parameters[0, 1:])
    a = x.reshape(-1, x.shape[-1])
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
    return run(graph, {"a": a}), expected.reshape(a.shape[0], -1)


def check_folder(folder):
    """Prints one line per case and returns the counts passed and failed."""
    passed = failed = 0
    cases = sorted(glob.glob(os.path.join(folder, "conv*_input.npy")) +
                   glob.glob(os.path.join(folder, "matmul*_input.npy")))
    for path in cases:
        prefix = path[:-len("input.npy")]
        name = os.path.basename(prefix).rstrip("_")
        check = matmul if name.startswith("matmul") else convolution
        reference, expected = check(prefix)
        difference = np.abs(reference.astype(np.int32) - expected.astype(np.int32))
        worst = int(difference.max())
        off = int(np.count_nonzero(difference))
        status = "PASS" if worst <= 1 else "FAIL"
        print("%s %s: %d values, %d differ by one LSB, largest difference %d"
              % (status, name, difference.size, off, worst))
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
