"""Write transform test vectors: TU descriptor, input block, expected block."""

import argparse

import numpy as np

import xform_model as model

SIZES = (4, 8, 16)
DEPTHS = (8, 10, 12)


def sign_pattern(kernel, index):
    return np.where(kernel[index] >= 0, 1, -1)


def residual_blocks(rng, size, depth, hor, ver):
    top = (1 << depth) - 1
    yield rng.integers(-top, top + 1, (size, size))
    yield rng.integers(-8, 9, (size, size))
    yield np.full((size, size), top)
    yield np.full((size, size), -top)
    # sign patterns of the basis functions give the largest coefficients
    mh = model.int_kernel(hor, size)
    mv = model.int_kernel(ver, size)
    k, l = rng.integers(0, size, 2)
    yield top * np.outer(sign_pattern(mv, k), sign_pattern(mh, l))
    # full scale on the basis functions with the largest magnitude sums, the 16-point DST-VII rows
    # with 935 among them
    k = int(np.argmax(np.abs(mv).sum(axis=1)))
    l = int(np.argmax(np.abs(mh).sum(axis=1)))
    yield top * np.outer(sign_pattern(mv, k), sign_pattern(mh, l))
    yield -top * np.outer(sign_pattern(mv, k), sign_pattern(mh, l))


def coefficient_blocks(rng, size, depth, hor, ver):
    yield rng.integers(model.COEF_MIN, model.COEF_MAX + 1, (size, size))
    sparse = np.zeros((size, size), dtype=np.int64)
    sparse[: size // 4 + 1, : size // 4 + 1] = rng.integers(-600, 601, (size // 4 + 1, size // 4 + 1))
    yield sparse
    yield np.full((size, size), model.COEF_MAX)
    yield np.full((size, size), model.COEF_MIN)
    # full-scale coefficients signed along the largest column of each kernel drive both clips
    mh = model.int_kernel(hor, size)
    mv = model.int_kernel(ver, size)
    y = int(np.argmax(np.abs(mv).sum(axis=0)))
    x = int(np.argmax(np.abs(mh).sum(axis=0)))
    pattern = np.outer(np.where(mv[:, y] >= 0, 1, -1), np.where(mh[:, x] >= 0, 1, -1))
    yield np.where(pattern > 0, model.COEF_MAX, model.COEF_MIN)
    yield np.where(pattern > 0, model.COEF_MIN, model.COEF_MAX)
    for residual in residual_blocks(rng, size, depth, hor, ver):
        yield model.fwd2d(residual, hor, ver, depth)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--inverse", action="store_true")
    parser.add_argument("--chain", action="store_true", help="expect the inverse of the forward")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rounds", type=int, default=2)
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    records = []
    for _ in range(args.rounds):
        for size in SIZES:
            for hor, ver in model.MTS_PAIRS:
                for depth in DEPTHS:
                    blocks = (coefficient_blocks if args.inverse else residual_blocks)(
                        rng, size, depth, hor, ver)
                    for block in blocks:
                        if args.chain:
                            result = model.inv2d(model.fwd2d(block, hor, ver, depth), hor, ver,
                                                 depth)
                        elif args.inverse:
                            result = model.inv2d(block, hor, ver, depth)
                        else:
                            result = model.fwd2d(block, hor, ver, depth)
                        records.append((size, hor, ver, depth, block, result))
    order = rng.permutation(len(records))
    with open(args.out, "w") as handle:
        for index in order:
            size, hor, ver, depth, block, result = records[index]
            handle.write(f"{size.bit_length() - 3} {hor} {ver} {(depth - 8) // 2}\n")
            handle.write(" ".join(str(int(v)) for v in block.flatten()) + "\n")
            handle.write(" ".join(str(int(v)) for v in result.flatten()) + "\n")


if __name__ == "__main__":
    main()
