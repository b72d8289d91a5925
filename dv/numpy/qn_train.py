#!/usr/bin/env python3
"""Float64 training run of the train200 network and a loss-curve checker."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from qn_ref import (conv_backward_data, conv_forward, conv_weight_gradient,  # noqa: E402
                    fc_backward, fc_forward, outer, relu, relu_backward)

PADS = (1, 1, 1, 1)


def forward(params, x):
    """x (B, 4, 8, 16) -> activations and the output (B, 8)."""
    a1 = np.stack([relu(conv_forward(image, params["conv1"], PADS)) for image in x])
    a2 = np.stack([relu(conv_forward(image, params["conv2"], PADS)) for image in a1])
    h1 = relu(fc_forward(params["fc1"], a2.reshape(len(x), -1)))
    y = fc_forward(params["fc2"], h1)
    return a1, a2, h1, y


def loss_of(y, t, imm):
    """The loss whose gradient MSE_GRAD forms: (IMM / 2) * sum (y - t)^2."""
    return 0.5 * imm * float(np.sum((y - t) ** 2))


def gradients(params, x, t, imm):
    a1, a2, h1, y = forward(params, x)
    e_out = (y - t) * imm
    grads = {"fc2": outer(e_out, h1)}
    e_h1 = relu_backward(fc_backward(params["fc2"], e_out), h1)
    grads["fc1"] = outer(e_h1, a2.reshape(len(x), -1))
    e_a2 = relu_backward(fc_backward(params["fc1"], e_h1).reshape(a2.shape), a2)
    grads["conv2"] = sum(conv_weight_gradient(a1[n], e_a2[n], PADS) for n in range(len(x)))
    e_a1 = np.stack([relu_backward(conv_backward_data(e_a2[n], params["conv2"], PADS), a1[n])
                     for n in range(len(x))])
    grads["conv1"] = sum(conv_weight_gradient(x[n], e_a1[n], PADS) for n in range(len(x)))
    return loss_of(y, t, imm), grads


def train(params, images, targets, steps, batch, eta, imm):
    losses = []
    for step in range(steps):
        first = (step * batch) % len(images)
        x, t = images[first:first + batch], targets[first:first + batch]
        loss, grads = gradients(params, x, t, imm)
        losses.append(loss)
        for name in params:
            params[name] = params[name] - eta * grads[name]
    return np.array(losses)


def load(folder, name):
    path = os.path.join(folder, name + ".npy")
    try:
        return np.load(path, allow_pickle=False).astype(np.float64)
    except Exception as error:  # any unreadable file is a failure
        raise SystemExit(f"qn_train: cannot read {path}: {error}")


def run_check(args):
    params = {name: load(args.folder, name) for name in ("conv1", "conv2", "fc1", "fc2")}
    images, targets = load(args.folder, "images"), load(args.folder, "targets")
    engine = load(args.folder, "losses")
    reference = train(params, images, targets, len(engine), args.batch, args.eta, args.imm)
    deviation = np.abs(engine - reference) / np.maximum(np.abs(reference), 1e-30)
    worst = int(np.argmax(deviation))
    for step in range(0, len(engine), max(1, len(engine) // 10)):
        print(f"qn_train: step {step} engine {engine[step]:.6g} NumPy {reference[step]:.6g}")
    print(f"qn_train: final engine {engine[-1]:.6g} NumPy {reference[-1]:.6g}, "
          f"largest relative deviation {deviation[worst]:.3g} at step {worst}")
    failed = deviation[worst] > args.rtol or not np.all(np.isfinite(engine))
    if reference[-1] > 0.5 * reference[0]:
        print("qn_train: the NumPy loss did not halve, so the run shows nothing")
        failed = True
    return 1 if failed else 0


def selftest():
    """Analytic gradients of the network against central differences."""
    rng = np.random.default_rng(3)
    params = {"conv1": 0.3 * rng.standard_normal((8, 4, 3, 3)),
              "conv2": 0.2 * rng.standard_normal((4, 8, 3, 3)),
              "fc1": 0.06 * rng.standard_normal((16, 512)),
              "fc2": 0.3 * rng.standard_normal((8, 16))}
    x = rng.standard_normal((2, 4, 8, 16))
    t = rng.standard_normal((2, 8))
    _, grads = gradients(params, x, t, 0.25)
    failures = 0
    for name in params:
        for _ in range(4):
            index = tuple(rng.integers(0, size) for size in params[name].shape)
            saved = params[name][index]
            params[name][index] = saved + 1e-6
            up = loss_of(forward(params, x)[3], t, 0.25)
            params[name][index] = saved - 1e-6
            down = loss_of(forward(params, x)[3], t, 0.25)
            params[name][index] = saved
            numeric = (up - down) / 2e-6
            if abs(numeric - grads[name][index]) > 1e-5 * max(1.0, abs(numeric)):
                print(f"qn_train: selftest {name}{index} analytic {grads[name][index]:.9g} "
                      f"numeric {numeric:.9g}")
                failures += 1
    print(f"qn_train: selftest {16 - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="mode", required=True)
    checker = sub.add_parser("check", help="compare the engine loss curve with a float64 run")
    checker.add_argument("folder", help="conv1, conv2, fc1, fc2, images, targets and losses .npy")
    checker.add_argument("--batch", type=int, default=4)
    checker.add_argument("--eta", type=float, required=True)
    checker.add_argument("--imm", type=float, required=True, help="MSE_GRAD immediate")
    checker.add_argument("--rtol", type=float, default=0.1)
    sub.add_parser("selftest", help="gradients against central differences")
    args = parser.parse_args()
    return selftest() if args.mode == "selftest" else run_check(args)


if __name__ == "__main__":
    sys.exit(main())
