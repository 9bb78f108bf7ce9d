"""Write 4x4 inverse transform vectors of every MTS pair, one TU a line, from the Python model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xform"))
import xform_model as model  # noqa: E402

SIZE = 4


def scan_order():
    """Up-right diagonal scan of a 4x4 group as (x, y), by x + y and then by x."""
    positions = [(x, y) for y in range(SIZE) for x in range(SIZE)]
    return sorted(positions, key=lambda p: (p[0] + p[1], p[0]))


def coefficient_block(rng, depth, pair):
    kind = rng.integers(0, 7)
    if kind == 0:
        return rng.integers(model.COEF_MIN, model.COEF_MAX + 1, (SIZE, SIZE))
    if kind == 1:
        return rng.integers(-40, 41, (SIZE, SIZE))
    if kind == 2:
        return rng.choice([model.COEF_MIN, model.COEF_MAX], (SIZE, SIZE))
    if kind == 3:
        # A few levels near the DC corner, as most quantized TUs look.
        block = np.zeros((SIZE, SIZE), dtype=np.int64)
        for _ in range(rng.integers(1, 4)):
            block[rng.integers(0, 2), rng.integers(0, 2)] = rng.integers(-3000, 3001)
        return block
    if kind == 4:
        # Forward coefficients of a full-scale residual come back to that residual.
        top = (1 << depth) - 1
        residual = rng.choice([-top, top], (SIZE, SIZE))
        hor, ver = model.MTS_PAIRS[pair]
        return model.fwd2d(residual, hor, ver, depth)
    if kind == 5:
        top = (1 << depth) - 1
        residual = rng.integers(-top, top + 1, (SIZE, SIZE))
        hor, ver = model.MTS_PAIRS[pair]
        return model.fwd2d(residual, hor, ver, depth)
    return np.zeros((SIZE, SIZE), dtype=np.int64)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    scan = scan_order()
    with open(args.out, "w") as handle:
        for tu in range(args.count):
            depth = int(rng.choice([8, 10, 12]))
            pair = int(rng.integers(0, 5))
            coef = coefficient_block(rng, depth, pair)
            hor, ver = model.MTS_PAIRS[pair]
            residual = model.inv2d(coef, hor, ver, depth)
            fields = [tu % 128, (depth - 8) // 2, pair]
            fields += [int(coef[y, x]) for x, y in scan]
            fields += [int(v) for v in residual.reshape(-1)]
            handle.write(" ".join(str(v) for v in fields) + "\n")


if __name__ == "__main__":
    main()
