#!/usr/bin/env python3
"""Convolution cases from onnxruntime for the top-level testbench."""

import argparse
import math
import os
import sys

import ml_dtypes
import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper

# name, int4, c_in, c_out, in_h, in_w, kh, kw, stride, pads (t, b, l, r), pad value, kind, depthwise
CASES = [
    ("ci_3x3_c16", 0, 16, 32, 8, 8, 3, 3, 1, (1, 1, 1, 1), 0, "integer"),
    ("ci_1x1_c32", 0, 32, 64, 16, 16, 1, 1, 1, (0, 0, 0, 0), 0, "integer"),
    ("ci_7x7_s2_c3", 0, 3, 24, 19, 19, 7, 7, 2, (3, 3, 3, 3), 0, "integer"),
    ("ci_5x3_pad_fold", 0, 12, 20, 9, 11, 5, 3, 1, (2, 1, 0, 1), -7, "integer"),
    ("ci_int4_odd", 1, 15, 17, 7, 9, 3, 3, 2, (1, 1, 1, 1), 0, "integer"),
    ("ci_int4_pad_fold", 1, 7, 33, 6, 6, 3, 3, 1, (1, 1, 1, 1), 5, "integer"),
    ("ql_3x3_c24", 0, 24, 40, 10, 10, 3, 3, 1, (1, 1, 1, 1), 3, "qlinear"),
    ("ql_1x1_c64", 0, 64, 32, 8, 8, 1, 1, 1, (0, 0, 0, 0), -12, "qlinear"),
    ("ql_5x5_s2", 0, 8, 16, 13, 13, 5, 5, 2, (2, 2, 2, 2), 0, "qlinear"),
]

# Depthwise cases, one group per channel, listed apart in cases_dw.lst
DW_CASES = [
    ("dw_ci_c40", 0, 40, 40, 9, 11, 3, 3, 1, (1, 1, 1, 1), -5, "integer", 1),
    ("dw_ci_s2_c21", 0, 21, 21, 12, 13, 3, 3, 2, (1, 1, 1, 1), 0, "integer", 1),
    ("dw_ci_wide_c64", 0, 64, 64, 6, 37, 3, 3, 1, (0, 0, 0, 0), 9, "integer", 1),
    ("dw_ql_c24", 0, 24, 24, 10, 10, 3, 3, 1, (1, 1, 1, 1), 3, "qlinear", 1),
    ("dw_ql_s2_c13", 0, 13, 13, 11, 9, 3, 3, 2, (0, 1, 0, 1), -4, "qlinear", 1),
]


def session(node, inputs, inits, out_type):
    graph = helper.make_graph([node], "case", inputs,
                              [helper.make_tensor_value_info("y", out_type, None)],
                              initializer=inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 21)])
    model.ir_version = 10
    return ort.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])


def pack_int4(values):
    """Pack signed values two per byte, low nibble first, after ml-dtypes' int4."""
    codes = values.astype(ml_dtypes.int4).view(np.uint8) & 0xF
    if codes.size % 2:
        codes = np.append(codes, np.uint8(0))
    return (codes[0::2] | (codes[1::2] << 4)).astype(np.uint8)


def pack_vectors(a, int4):
    """Pack the last axis of a channel-last array, one vector at a time."""
    flat = a.reshape(-1, a.shape[-1])
    if not int4:
        return flat.astype(np.int8).view(np.uint8).reshape(-1)
    return np.concatenate([pack_int4(v) for v in flat])


def param_table(bias, mult, shift):
    table = bytearray(32 + 16 * len(bias))
    for j, (b, m, s) in enumerate(zip(bias, mult, shift)):
        base = 32 + 16 * j
        table[base:base + 4] = int(b).to_bytes(4, "little", signed=True)
        table[base + 4:base + 8] = int(m).to_bytes(4, "little", signed=True)
        table[base + 8] = int(s)
    return np.frombuffer(bytes(table), dtype=np.uint8)


def quant_multiplier(real):
    """Return MULT and SHIFT with MULT / 2^SHIFT close to real and MULT in [2^30, 2^31)."""
    exp = math.floor(math.log2(real))
    shift = 30 - exp
    mult = round(real * 2.0 ** shift)
    if mult >= 1 << 31:
        mult //= 2
        shift -= 1
    assert 0 <= shift < 64
    return mult, shift


def write_hex(path, data, width=2):
    with open(path, "w") as f:
        for v in data:
            f.write(f"{int(v):0{width}x}\n")


def make_case(rng, spec, out_dir):
    name, int4, c_in, c_out, in_h, in_w, kh, kw, stride, pads, pad_value, kind = spec[:12]
    depthwise = spec[12] if len(spec) > 12 else 0
    group = c_in if depthwise else 1
    lo, hi = (-8, 7) if int4 else (-128, 127)
    x = rng.integers(lo, hi + 1, size=(in_h, in_w, c_in), dtype=np.int64)
    w = rng.integers(lo, hi + 1, size=(c_out, kh, kw, c_in // group), dtype=np.int64)
    pt, pb, pl, pr = pads
    out_h = (in_h + pt + pb - kh) // stride + 1
    out_w = (in_w + pl + pr - kw) // stride + 1

    # Tensors in ONNX order
    x_nchw = x.transpose(2, 0, 1)[None].astype(np.int8)
    w_oihw = w.transpose(0, 3, 1, 2).astype(np.int8)
    inputs = [helper.make_tensor_value_info("x", TensorProto.INT8, list(x_nchw.shape))]
    attrs = dict(kernel_shape=[kh, kw], strides=[stride, stride], pads=[pt, pl, pb, pr], group=group)
    wsum = w.reshape(c_out, -1).sum(axis=1)

    if kind == "integer":
        # Raw accumulators: the zero point is the pad value, folded into the bias
        inits = [helper.make_tensor("w", TensorProto.INT8, list(w_oihw.shape), w_oihw.flatten().tolist()),
                 helper.make_tensor("xz", TensorProto.INT8, [], [pad_value])]
        node = helper.make_node("ConvInteger", ["x", "w", "xz"], ["y"], **attrs)
        y = session(node, inputs, inits, TensorProto.INT32).run(None, {"x": x_nchw})[0][0].transpose(1, 2, 0)
        bias = -pad_value * wsum
        mult = np.ones(c_out, dtype=np.int64)
        shift = np.zeros(c_out, dtype=np.int64)
        out_fmt, out_zp, tol = 2, 0, 0
        expect = np.ascontiguousarray(y, dtype="<i4").view(np.uint8).reshape(-1)
    else:
        # Requantized outputs from float scales
        x_scale = 0.02
        w_scale = rng.uniform(0.005, 0.02, size=c_out).astype(np.float32)
        y_zp = int(rng.integers(-10, 11))
        acc_std = math.sqrt(kh * kw * c_in // group) * 74.0 * 74.0
        y_scale = float(acc_std * x_scale * float(w_scale.mean()) / 40.0)
        qbias = rng.integers(-3000, 3001, size=c_out)
        inits = [
            helper.make_tensor("xs", TensorProto.FLOAT, [], [x_scale]),
            helper.make_tensor("xz", TensorProto.INT8, [], [pad_value]),
            helper.make_tensor("w", TensorProto.INT8, list(w_oihw.shape), w_oihw.flatten().tolist()),
            helper.make_tensor("ws", TensorProto.FLOAT, [c_out], w_scale.tolist()),
            helper.make_tensor("wz", TensorProto.INT8, [c_out], [0] * c_out),
            helper.make_tensor("ys", TensorProto.FLOAT, [], [y_scale]),
            helper.make_tensor("yz", TensorProto.INT8, [], [y_zp]),
            helper.make_tensor("b", TensorProto.INT32, [c_out], qbias.tolist()),
        ]
        node = helper.make_node("QLinearConv", ["x", "xs", "xz", "w", "ws", "wz", "ys", "yz", "b"], ["y"],
                                **attrs)
        y = session(node, inputs, inits, TensorProto.INT8).run(None, {"x": x_nchw})[0][0].transpose(1, 2, 0)
        bias = qbias - pad_value * wsum
        pairs = [quant_multiplier(x_scale * float(s) / y_scale) for s in w_scale]
        mult = np.array([p[0] for p in pairs])
        shift = np.array([p[1] for p in pairs])
        out_fmt, out_zp, tol = 0, y_zp, 1
        expect = np.ascontiguousarray(y, dtype=np.int8).view(np.uint8).reshape(-1)

    # Write one byte or word a line; ConvInteger cases are exact INT32, QLinearConv within one LSB
    case_dir = os.path.join(out_dir, name)
    os.makedirs(case_dir, exist_ok=True)
    pad_byte = (pad_value & 0xF) if int4 else (pad_value & 0xFF)
    cfg = [in_h, in_w, c_in, c_out, kh, kw, stride, pt, pb, pl, pr, pad_byte, int4, out_fmt, out_zp & 0xFF,
           0x80, 0x7F, tol, depthwise]
    write_hex(os.path.join(case_dir, "cfg.hex"), cfg, 8)
    write_hex(os.path.join(case_dir, "input.hex"), pack_vectors(x, int4))
    write_hex(os.path.join(case_dir, "weight.hex"),
              np.concatenate([pack_vectors(w[j], int4) for j in range(c_out)]))
    write_hex(os.path.join(case_dir, "param.hex"), param_table(bias, mult, shift))
    write_hex(os.path.join(case_dir, "expect.hex"), expect)
    print(f"{name}: {kind}{', depthwise' if depthwise else ''}, {in_h}x{in_w}x{c_in} -> {out_h}x{out_w}x{c_out}, "
          f"k{kh}x{kw} s{stride}, {'INT4' if int4 else 'INT8'}, {expect.size} expected bytes")
    return name


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="build/dv/cases", help="output directory")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print(f"onnxruntime {ort.__version__}, onnx {onnx.__version__}, ml-dtypes {ml_dtypes.__version__}")
    rng = np.random.default_rng(args.seed)
    for cases, list_name in ((CASES, "cases.lst"), (DW_CASES, "cases_dw.lst")):
        names = [make_case(rng, spec, args.out) for spec in cases]
        with open(os.path.join(args.out, list_name), "w") as f:
            f.write("\n".join(names) + "\n")
        print(f"{len(names)} cases listed in {os.path.join(args.out, list_name)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
