"""Write quantizer test vectors, one beat of 16 lanes a line."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "xform"))
import xform_model as model  # noqa: E402

LANES = 16


def coefficients(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        return rng.integers(model.COEF_MIN, model.COEF_MAX + 1, LANES)
    if kind == 1:
        return rng.integers(-300, 301, LANES)
    if kind == 2:
        return rng.choice([model.COEF_MIN, model.COEF_MAX, -1, 0, 1], LANES)
    return rng.integers(-40, 41, LANES)


def levels(rng):
    kind = rng.integers(0, 3)
    if kind == 0:
        return rng.integers(-model.LEVEL_MAX, model.LEVEL_MAX + 1, LANES)
    if kind == 1:
        return rng.integers(-20, 21, LANES)
    return rng.choice([-model.LEVEL_MAX, model.LEVEL_MAX, -1, 0, 1, 2], LANES)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--repeat", type=int, default=3)
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as handle:
        for depth in (8, 10, 12):
            for qp in range(model.qp_max(depth) + 1):
                for size in (4, 8, 16):
                    for _ in range(args.repeat):
                        coef = coefficients(rng)
                        level_in = levels(rng)
                        dq = int(rng.integers(0, 2))
                        q1 = rng.integers(0, 2, LANES).astype(bool)
                        level_out = model.quant(coef, qp, size, depth)
                        coef_out = model.dequant(level_in, qp, size, depth, q1 if dq else None)
                        mask = sum(int(flag) << lane for lane, flag in enumerate(q1))
                        fields = [qp, size.bit_length() - 3, (depth - 8) // 2, dq, mask]
                        fields += list(coef) + list(level_out) + list(level_in) + list(coef_out)
                        handle.write(" ".join(str(int(v)) for v in fields) + "\n")


if __name__ == "__main__":
    main()
