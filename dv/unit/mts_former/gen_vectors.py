"""Write five-pair forward transform vectors at 4, 8 and 16 points, one TU a line."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xform"))
import xform_model as model  # noqa: E402

GROUP_SIDE = 4


def group_scan(groups_per_side):
    """Up-right diagonal scan of an n x n grid as (x, y), by x + y and then by x."""
    cells = [(x, y) for y in range(groups_per_side) for x in range(groups_per_side)]
    return sorted(cells, key=lambda p: (p[0] + p[1], p[0]))


def residual_block(rng, size, depth):
    top = (1 << depth) - 1
    kind = rng.integers(0, 7)
    if kind == 0:
        return rng.integers(-top, top + 1, (size, size))
    if kind == 1:
        return rng.integers(-20, 21, (size, size))
    if kind == 2:
        return rng.choice([-top, top], (size, size))
    if kind == 3:
        # Signs of a basis function at full scale give the largest coefficient of that function.
        pair = model.MTS_PAIRS[rng.integers(0, 5)]
        hor = model.int_kernel(pair[0], size)[rng.integers(0, size)]
        ver = model.int_kernel(pair[1], size)[rng.integers(0, size)]
        return np.where(np.outer(ver, hor) >= 0, top, -top)
    if kind == 4:
        return rng.integers(model.RESID_MIN, model.RESID_MAX + 1, (size, size))
    if kind == 5:
        block = np.zeros((size, size), dtype=np.int64)
        block[rng.integers(0, size), rng.integers(0, size)] = rng.choice([-top, top])
        return block
    return np.zeros((size, size), dtype=np.int64)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1500)
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    inner = group_scan(GROUP_SIDE)
    with open(args.out, "w") as handle:
        for tu in range(args.count):
            depth = int(rng.choice([8, 10, 12]))
            size_code = int(rng.integers(0, 3))
            size = 4 << size_code
            residual = residual_block(rng, size, depth)
            coef = [model.fwd2d(residual, hor, ver, depth) for hor, ver in model.MTS_PAIRS]
            fields = [tu % 128, (depth - 8) // 2, size_code] + [int(v) for v in residual.reshape(-1)]
            # groups in the order they leave, from the last of the scan down to group 0
            for group_x, group_y in reversed(group_scan(size // GROUP_SIDE)):
                for pair in range(len(model.MTS_PAIRS)):
                    fields += [int(coef[pair][GROUP_SIDE * group_y + y, GROUP_SIDE * group_x + x])
                               for x, y in inner]
            handle.write(" ".join(str(v) for v in fields) + "\n")


if __name__ == "__main__":
    main()
