#!/usr/bin/env python3
"""Random single-command runs of the distributor testbench under random stall profiles."""
import argparse
import random
import subprocess
import sys

# grant, descriptor and writeback probabilities, credit delay
STALLS = [
    "stall=1,1,1,1",
    "stall=0.2,0.15,0.2,60",
    "stall=1,0.05,1,1",
    "stall=0.1,1,1,1",
    "stall=1,1,0.1,30",
]
WORD_BUDGET = 5000


def pads(pad, edge):
    return [pad if edge & bit else 0 for bit in (1, 2, 4, 8)]


def conv_shape():
    while True:
        k = random.randint(1, 16)
        pad = random.randint(0, min(k - 1, 7))
        edge = random.randint(0, 15)
        cin, cout = random.randint(1, 20), random.randint(1, 64)
        h, w = random.randint(1, 24), random.randint(1, 64)
        top, bottom, left, right = pads(pad, edge)
        out_h, out_w = h + top + bottom - k + 1, w + left + right - k + 1
        if not (1 <= out_h <= 64 and 1 <= out_w <= 64):
            continue
        bwd, fp32 = random.randint(0, 1), random.randint(0, 1)
        rows_in = cout if bwd else cin
        rows_out = cin if bwd else cout
        out_words = (out_w + 7) // 8 if fp32 else (out_w + 15) // 16
        words = (rows_in * h * ((w + 15) // 16) + ((cout + 15) // 16) * cin * k * k +
                 rows_out * out_h * out_words)
        if words <= WORD_BUDGET:
            return "cfg=%d,%d,%d,%d,%d,%d,%d,%x,%d" % (bwd, cin, cout, h, w, k, pad, edge, fp32)


def wgrad_shape():
    while True:
        k = random.randint(1, 16)
        pad = random.randint(0, min(k - 1, 7))
        edge = random.randint(0, 15)
        cin, cout = random.randint(1, 12), random.randint(1, 64)
        h, w = random.randint(1, 24), random.randint(1, 64)
        top, bottom, left, right = pads(pad, edge)
        out_h, out_w = h + top + bottom - k + 1, w + left + right - k + 1
        if not (1 <= out_h <= 64 and 1 <= out_w <= 64):
            continue
        words = (cin * h * ((w + 15) // 16) + cout * out_h * ((out_w + 15) // 16) +
                 2 * ((cout + 15) // 16) * cin * k * k)
        if words <= WORD_BUDGET:
            return "wcfg=%d,%d,%d,%d,%d,%d,%x,%d" % (cin, cout, h, w, k, pad, edge,
                                                     random.randint(0, 1))


def fc_shape():
    while True:
        kind, images = random.randint(1, 2), random.randint(1, 16)
        inputs = random.choice([random.randint(1, 1024), random.randint(1, 64)])
        if kind == 2:
            outputs = random.randint(1, 16)
        else:
            outputs = random.choice([random.randint(1, 300), random.randint(1, 40)])
        acc = random.randint(0, 1)
        fp32 = random.randint(0, 1) or acc
        in_words = (inputs + 15) // 16
        span = outputs if kind == 1 else inputs
        out_words = (span + 7) // 8 if fp32 else (span + 15) // 16
        words = (outputs * in_words + (images * in_words if kind == 1 else images) +
                 images * out_words)
        if words <= WORD_BUDGET:
            return "fc=%d,%d,%d,%d,%d,%d" % (kind, images, inputs, outputs, fp32, acc)


def outer_shape():
    while True:
        images = random.randint(1, 16)
        inputs, outputs = random.randint(1, 400), random.randint(1, 200)
        words = (images * ((inputs + 15) // 16) + images * ((outputs + 15) // 16) +
                 outputs * ((inputs + 7) // 8))
        if words <= WORD_BUDGET:
            return "ocfg=%d,%d,%d,%d" % (images, inputs, outputs, random.randint(0, 1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("binary", help="tb_dist_n4 or tb_dist_n16 from dv/unit/dist/Makefile")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=100)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per run")
    args = parser.parse_args()
    random.seed(args.seed)

    failures = 0
    for _ in range(args.runs):
        shape = random.choice([conv_shape, wgrad_shape, fc_shape, outer_shape])()
        stall = random.choice(STALLS)
        command = [args.binary, "+verilator+rand+reset+2", "+verilator+seed+7",
                   "seed=%d" % random.randint(1, 10**6), stall, shape]
        try:
            result = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout)
            output = result.stdout + result.stderr
            passed = result.returncode == 0 and "PASS" in output
        except subprocess.TimeoutExpired:
            passed, output = False, "timeout after %d s" % args.timeout
        if not passed:
            failures += 1
            tail = output.strip().splitlines()[-3:]
            print("FAIL %s" % " ".join(command[3:]), *tail, sep="\n  ", flush=True)
    print("%d runs, %d failed" % (args.runs, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
