"""Write 4x4 five-pair forward transform vectors, one TU a line, from the Python transform model."""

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


def residual_block(rng, depth):
    top = (1 << depth) - 1
    kind = rng.integers(0, 6)
    if kind == 0:
        return rng.integers(-top, top + 1, (SIZE, SIZE))
    if kind == 1:
        return rng.integers(-20, 21, (SIZE, SIZE))
    if kind == 2:
        return rng.choice([-top, top], (SIZE, SIZE))
    if kind == 3:
        # Signs of a basis function at full scale give the largest coefficient of that function.
        pair = model.MTS_PAIRS[rng.integers(0, 5)]
        hor = model.int_kernel(pair[0], SIZE)[rng.integers(0, SIZE)]
        ver = model.int_kernel(pair[1], SIZE)[rng.integers(0, SIZE)]
        return np.where(np.outer(ver, hor) >= 0, top, -top)
    if kind == 4:
        return rng.integers(model.RESID_MIN, model.RESID_MAX + 1, (SIZE, SIZE))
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
            residual = residual_block(rng, depth)
            fields = [tu % 128, (depth - 8) // 2] + [int(v) for v in residual.reshape(-1)]
            for hor, ver in model.MTS_PAIRS:
                coef = model.fwd2d(residual, hor, ver, depth)
                fields += [int(coef[y, x]) for x, y in scan]
            handle.write(" ".join(str(v) for v in fields) + "\n")


if __name__ == "__main__":
    main()
