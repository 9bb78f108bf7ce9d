"""Write prediction test vectors: request, raw references, availability, expected block."""

import argparse

import numpy as np

import pred_model as model

REF_SIDE = 32
UNIT = 4


def availability(rng, size):
    """Per-unit flags of the used runs, drawn from the cases the picture edges produce."""
    units = 2 * size // UNIT
    kind = rng.integers(0, 6)
    if kind == 0:
        return False, [False] * units, [False] * units
    if kind == 1:
        return True, [True] * units, [True] * units
    if kind == 2:
        half = units // 2
        return True, [True] * units, [True] * half + [False] * (units - half)
    if kind == 3:
        return False, [True] * units, [False] * units
    if kind == 4:
        return False, [False] * units, [True] * (units // 2) + [False] * (units - units // 2)
    return bool(rng.integers(0, 2)), list(rng.integers(0, 2, units).astype(bool)), \
        list(rng.integers(0, 2, units).astype(bool))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=600)
    parser.add_argument("--modes", default="dc", choices=["dc", "all"])
    parser.add_argument("--table", help="write a random MIP table here and use it")
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    table = [int(v) for v in rng.integers(0, 256, 5120)]
    if args.table:
        with open(args.table, "w") as handle:
            handle.write(" ".join(str(v) for v in table) + "\n")
    with open(args.out, "w") as handle:
        for _ in range(args.count):
            size = int(rng.choice([4, 8, 16]))
            depth = int(rng.choice([8, 10, 12]))
            chroma = bool(rng.integers(0, 4) == 0) and size == 8
            mode = model.DC if args.modes == "dc" else int(rng.integers(0, 35))
            mip = args.modes == "all" and args.table is not None and not chroma and \
                rng.integers(0, 4) == 0
            transpose = int(rng.integers(0, 2)) if mip else 0
            if mip:
                mode = int(rng.integers(0, model.mip_matrices(size)))
            top = (1 << depth) - 1
            if rng.integers(0, 4) == 0:
                samples = rng.choice([0, top], 2 * REF_SIDE + 1)
            else:
                samples = rng.integers(0, top + 1, 2 * REF_SIDE + 1)
            corner = int(samples[0])
            above = [int(v) for v in samples[1:REF_SIDE + 1]]
            left = [int(v) for v in samples[REF_SIDE + 1:]]
            corner_ok, above_units, left_units = availability(rng, size)
            above_ok = [above_units[i // UNIT] for i in range(2 * size)]
            left_ok = [left_units[i // UNIT] for i in range(2 * size)]
            if mip:
                pred = model.mip_block(size, depth, transpose, mode, corner, above, left,
                                       corner_ok, above_ok, left_ok, table)
            else:
                pred = model.predict_block(size, depth, chroma, mode, corner, above, left,
                                           corner_ok, above_ok, left_ok)
            above_mask = sum(int(flag) << unit for unit, flag in enumerate(above_units))
            left_mask = sum(int(flag) << unit for unit, flag in enumerate(left_units))
            fields = [size.bit_length() - 3, int(chroma), int(mip), transpose, mode,
                      (depth - 8) // 2,
                      int(corner_ok), above_mask, left_mask, corner] + above + left
            handle.write(" ".join(str(v) for v in fields) + "\n")
            handle.write(" ".join(str(int(v)) for v in pred.flatten()) + "\n")


if __name__ == "__main__":
    main()
