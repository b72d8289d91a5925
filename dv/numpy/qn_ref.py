#!/usr/bin/env python3
# Inputs are .npy arrays: float32/float64 values, uint16 raw BF16 or uint32 raw FP32 bits.
"""Float64 reference of the Quadrant-NPU training computations and a dot-product checker."""

import argparse
import sys

import ml_dtypes
import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

FP32_MAX = float(np.finfo(np.float32).max)
ULP_HALF = 2.0 ** -24
BF16_HALF = 2.0 ** -8
TINY = 2.0 ** -149


def bf16(values):
    """Round to BF16 (nearest even) and widen to float64."""
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).astype(np.float64)


def pad_map(x, pads):
    pt, pb, pl, pr = pads
    return np.pad(x, ((0, 0), (pt, pb), (pl, pr)))


# training computations

def conv_forward(x, w, pads=(0, 0, 0, 0)):
    """x (CIN, H, W), w (COUT, CIN, K, K) -> (COUT, OH, OW), with padding taps skipped."""
    k = w.shape[-1]
    windows = sliding_window_view(pad_map(x, pads), (k, k), axis=(1, 2))
    return np.einsum("cyxij,ocij->oyx", windows, w)


def conv_backward_data(e, w, pads=(0, 0, 0, 0)):
    """e (COUT, H, W), w (COUT, CIN, K, K) -> input error (CIN, OH, OW)."""
    k = w.shape[-1]
    windows = sliding_window_view(pad_map(e, pads), (k, k), axis=(1, 2))
    return np.einsum("oyxij,ocij->cyx", windows, w[:, :, ::-1, ::-1])


def conv_weight_gradient(x, e, pads=(0, 0, 0, 0)):
    """x (CIN, H, W), e (COUT, OH, OW) -> kernel gradient (COUT, CIN, K, K)."""
    oh, ow = e.shape[1:]
    windows = sliding_window_view(pad_map(x, pads), (oh, ow), axis=(1, 2))
    return np.einsum("cijyx,oyx->ocij", windows, e)


def bias_add(x, bias):
    return x + bias[:, None, None]


def relu(x):
    return np.where(x > 0, x, 0.0)


def relu_backward(grad, pre):
    return np.where(pre > 0, grad, 0.0)


def mse_grad(y, target, imm, exponent):
    """((y - t) * IMM) * 2^e, IMM usually 2 / elements."""
    return (y - target) * imm * 2.0 ** exponent


def bias_gradient(e):
    return e.sum(axis=(1, 2))


def fc_forward(w, x):
    """w (OUT, IN), x (IMG, IN) -> (IMG, OUT)."""
    return x @ w.T


def fc_backward(w, e):
    """w (OUT, IN), e (IMG, OUT) -> (IMG, IN)."""
    return e @ w


def outer(s, x):
    """s (IMG, OUT), x (IMG, IN) -> (OUT, IN)."""
    return s.T @ x


# reference, absolute sum and term count of every dot product

def conv_terms(x, w, pads):
    mask = np.ones((1,) + x.shape[1:])
    count = conv_forward(mask, np.ones((1, 1) + w.shape[2:]), pads)[0] * x.shape[0]
    return conv_forward(x, w, pads), conv_forward(np.abs(x), np.abs(w), pads), count[None]


def conv_bwd_terms(e, w, pads):
    mask = np.ones((1,) + e.shape[1:])
    count = conv_backward_data(mask, np.ones((1, 1) + w.shape[2:]), pads)[0] * e.shape[0]
    return (conv_backward_data(e, w, pads), conv_backward_data(np.abs(e), np.abs(w), pads),
            count[None])


def wgrad_terms(x, e, pads):
    # a leading image axis sums the gradients of the images, as ACC does
    if x.ndim == 4:
        parts = [wgrad_terms(xi, ei, pads) for xi, ei in zip(x, e)]
        return tuple(sum(part[i] for part in parts) for i in range(3))
    mask = np.ones((1,) + x.shape[1:])
    count = conv_weight_gradient(mask, np.ones((1,) + e.shape[1:]), pads)
    return conv_weight_gradient(x, e, pads), conv_weight_gradient(np.abs(x), np.abs(e), pads), count


def fc_terms(w, x, _pads=None):
    return fc_forward(w, x), fc_forward(np.abs(w), np.abs(x)), np.full((1, 1), w.shape[1])


def fc_bwd_terms(w, e, _pads=None):
    return fc_backward(w, e), fc_backward(np.abs(w), np.abs(e)), np.full((1, 1), w.shape[0])


def outer_terms(s, x, _pads=None):
    return outer(s, x), outer(np.abs(s), np.abs(x)), np.full((1, 1), s.shape[0])


def bias_grad_terms(a, _unused, _pads=None):
    count = np.full(a.shape[:1], a.shape[1] * a.shape[2])
    return bias_gradient(a), bias_gradient(np.abs(a)), count


OPS = {
    # name: (terms, operand names and shapes, operands rounded to BF16)
    "conv_fwd": (conv_terms, "x (CIN,H,W) w (COUT,CIN,K,K)", True),
    "conv_bwd": (conv_bwd_terms, "e (COUT,H,W) w (COUT,CIN,K,K)", True),
    "conv_wgrad": (wgrad_terms, "x ([IMG,]CIN,H,W) e ([IMG,]COUT,OH,OW)", True),
    "fc_fwd": (fc_terms, "w (OUT,IN) x (IMG,IN)", True),
    "fc_bwd": (fc_bwd_terms, "w (OUT,IN) e (IMG,OUT)", True),
    "outer": (outer_terms, "s (IMG,OUT) x (IMG,IN)", True),
    "bias_grad": (bias_grad_terms, "a (CH,H,W), second operand ignored", False),
}


# file input

def read_array(path, role):
    try:
        data = np.load(path, allow_pickle=False)
    except Exception as error:  # any unreadable file is a failure
        raise SystemExit(f"qn_ref: cannot read {role} {path}: {error}")
    if data.dtype == np.uint16:
        return data.view(ml_dtypes.bfloat16).astype(np.float64)
    if data.dtype == np.uint32:
        return data.view(np.float32).astype(np.float64)
    if data.dtype not in (np.float32, np.float64):
        raise SystemExit(f"qn_ref: {role} {path} has unsupported dtype {data.dtype}")
    return data.astype(np.float64)


# checker

def check(ref, magnitude, count, got, init=None, bf16_out=False):
    """Return a boolean array: |got - ref| within count * 2^-24 * sum|a*b| of each dot product."""
    ref = np.broadcast_to(ref, got.shape).astype(np.float64)
    magnitude = np.broadcast_to(magnitude, got.shape).astype(np.float64)
    count = np.broadcast_to(count, got.shape).astype(np.float64)
    if init is not None:
        ref = ref + init
        magnitude = magnitude + np.abs(init)
        count = count + 1

    with np.errstate(invalid="ignore", over="ignore"):
        tolerance = count * ULP_HALF * magnitude + count * TINY
        if bf16_out:
            tolerance = tolerance + BF16_HALF * (np.abs(ref) + tolerance)
        finite_case = np.isfinite(ref) & (np.abs(ref) + tolerance <= FP32_MAX)
        close = np.abs(got - ref) <= tolerance
    # out of the FP32 range the engine must give a non-finite value
    return np.where(finite_case, np.isfinite(got) & close, ~np.isfinite(got) | ~np.isfinite(ref))


def run_check(args):
    terms, _, rounded = OPS[args.op]
    a = read_array(args.a, "operand A")
    b = read_array(args.b, "operand B")
    got = read_array(args.out, "output")
    init = read_array(args.init, "initial value") if args.init else None
    if rounded:
        a, b = bf16(a), bf16(b)

    try:
        ref, magnitude, count = terms(a, b, tuple(args.pad))
        if got.shape != ref.shape or (init is not None and init.shape != ref.shape):
            raise ValueError(f"output {got.shape}, expected {ref.shape}")
        ok = check(ref, magnitude, count, got, init, args.bf16_out)
    except ValueError as error:
        raise SystemExit(f"qn_ref: shapes do not fit {args.op}: {error}")

    failed = np.argwhere(~ok)
    for position in failed[:10]:
        index = tuple(int(i) for i in position)
        want = float(ref[index]) + (float(init[index]) if init is not None else 0.0)
        print(f"qn_ref: mismatch {args.op}{list(index)} got {float(got[index]):.9g} "
              f"want {want:.9g}", file=sys.stderr)
    passed = int(ok.sum())
    print(f"qn_ref: {passed} passed, {ok.size - passed} failed")
    return 0 if ok.size and passed == ok.size else 1


# self-test

def numeric_gradient(loss, value, eps=1e-6):
    grad = np.zeros_like(value)
    for index in np.ndindex(value.shape):
        saved = value[index]
        value[index] = saved + eps
        up = loss()
        value[index] = saved - eps
        down = loss()
        value[index] = saved
        grad[index] = (up - down) / (2 * eps)
    return grad


def float32_sequential(a, b, pairs):
    """Engine-like FP32 accumulation of products in the given order."""
    acc = np.float32(0)
    for i, j in pairs:
        acc = np.float32(acc + np.float32(a[i]) * np.float32(b[j]))
    return acc


def selftest():
    rng = np.random.default_rng(7)
    failures = 0

    # conv layer: forward, loss, backward against finite differences
    x = rng.standard_normal((2, 5, 6))
    w = rng.standard_normal((3, 2, 3, 3))
    bias = rng.standard_normal(3)
    target = rng.standard_normal((3, 5, 6))
    pads = (1, 1, 1, 1)

    def loss():
        y = relu(bias_add(conv_forward(x, w, pads), bias))
        return 0.5 * np.sum((y - target) ** 2)

    pre = bias_add(conv_forward(x, w, pads), bias)
    e = relu_backward(mse_grad(relu(pre), target, 1.0, 0), pre)
    analytic = {
        "weight": conv_weight_gradient(x, e, pads),
        "bias": bias_gradient(e),
        "input": conv_backward_data(e, w, (2 - pads[0], 2 - pads[1], 2 - pads[2], 2 - pads[3])),
    }
    numeric = {"weight": numeric_gradient(loss, w), "bias": numeric_gradient(loss, bias),
               "input": numeric_gradient(loss, x)}
    for name in analytic:
        if not np.allclose(analytic[name], numeric[name], rtol=1e-5, atol=1e-6):
            print(f"qn_ref: selftest conv {name} gradient mismatch")
            failures += 1

    # fully connected layer
    fw = rng.standard_normal((4, 7))
    fx = rng.standard_normal((3, 7))
    ft = rng.standard_normal((3, 4))

    def fc_loss():
        return 0.5 * np.sum((fc_forward(fw, fx) - ft) ** 2)

    fe = fc_forward(fw, fx) - ft
    if not np.allclose(outer(fe, fx), numeric_gradient(fc_loss, fw), rtol=1e-5, atol=1e-6):
        print("qn_ref: selftest fc weight gradient mismatch")
        failures += 1
    if not np.allclose(fc_backward(fw, fe), numeric_gradient(fc_loss, fx), rtol=1e-5, atol=1e-6):
        print("qn_ref: selftest fc input gradient mismatch")
        failures += 1

    # checker accepts FP32 accumulation and rejects a one-ulp-scale error far above the bound
    a = bf16(rng.standard_normal((4, 64)))
    b = bf16(rng.standard_normal((3, 64)))
    engine = np.array([[float32_sequential(a[o], b[n], [(i, i) for i in range(64)])
                        for o in range(4)] for n in range(3)], dtype=np.float64)
    ref, magnitude, count = fc_terms(a, b)
    if not check(ref, magnitude, count, engine).all():
        print("qn_ref: selftest checker rejected FP32 accumulation")
        failures += 1
    wrong = engine.copy()
    wrong[1, 2] += 64 * 2.0 ** -24 * magnitude[1, 2] * 2 + 1e-3
    if check(ref, magnitude, count, wrong)[1, 2]:
        print("qn_ref: selftest checker accepted a wrong value")
        failures += 1

    # BF16 rounding is nearest even
    ties = bf16(np.array([1.00390625, 1.01171875, 3.4e38], dtype=np.float32))
    if not (ties[0] == 1.0 and ties[1] == 1.015625 and np.isinf(ties[2])):
        print("qn_ref: selftest BF16 rounding mismatch")
        failures += 1

    print(f"qn_ref: {8 - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="mode", required=True)
    checker = sub.add_parser("check", help="check engine FP32 dot products")
    checker.add_argument("op", choices=sorted(OPS))
    checker.add_argument("a", help="first operand .npy")
    checker.add_argument("b", help="second operand .npy")
    checker.add_argument("out", help="engine output .npy")
    checker.add_argument("--pad", type=int, nargs=4, default=[0, 0, 0, 0],
                         metavar=("TOP", "BOTTOM", "LEFT", "RIGHT"))
    checker.add_argument("--init", help="value at C before an ACC command .npy")
    checker.add_argument("--bf16-out", action="store_true", help="engine output was rounded to BF16")
    sub.add_parser("selftest", help="check the reference itself")
    sub.add_parser("ops", help="list operations and operand shapes")
    args = parser.parse_args()

    if args.mode == "ops":
        for name, (_, shapes, _) in OPS.items():
            print(f"{name}: {shapes}")
        return 0
    if args.mode == "selftest":
        return selftest()
    return run_check(args)


if __name__ == "__main__":
    sys.exit(main())
