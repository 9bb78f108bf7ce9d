"""Check the integer kernels against the real transforms and the bounds of the Decoding process."""

import sys

import numpy as np
import scipy.fft

import xform_model as model

ENTRY_BOUND = 1.5
GRAM_BOUND_PER_POINT = 20
COEF_BOUND_FRACTION = 0.03
BLOCKS_PER_CASE = 200


def real_2d(block, hor, ver):
    if hor == model.DCT2 and ver == model.DCT2:
        return scipy.fft.dctn(block.astype(float), type=2, norm="ortho")
    size = block.shape[0]
    return model.real_kernel(ver, size) @ block @ model.real_kernel(hor, size).T


def unclipped_stages(residual, hor, ver, depth):
    size = residual.shape[0]
    log2 = size.bit_length() - 1
    first = log2 + depth - 9
    rows = (residual @ model.int_kernel(hor, size).T + (1 << (first - 1))) >> first
    cols = (model.int_kernel(ver, size) @ rows + (1 << (log2 + 5))) >> (log2 + 6)
    return rows, cols


def main():
    rng = np.random.default_rng(7)
    failures = []
    print(f"{'kernel':9} {'N':>3} {'entry dev':>10} {'gram dev':>9} {'max row sum':>12}")
    for size in (4, 8, 16):
        for kind in (model.DCT2, model.DST7, model.DCT8):
            matrix = model.int_kernel(kind, size)
            entry = np.abs(matrix - 64 * np.sqrt(size) * model.real_kernel(kind, size)).max()
            gram = np.abs(matrix @ matrix.T - 4096 * size * np.eye(size)).max()
            row_sum = max(np.abs(matrix).sum(axis=0).max(), np.abs(matrix).sum(axis=1).max())
            print(f"{model.KERNEL_NAMES[kind]:9} {size:3} {entry:10.3f} {gram:9.0f} {row_sum:12}")
            if entry > ENTRY_BOUND:
                failures.append(f"{model.KERNEL_NAMES[kind]} {size}: entry deviation {entry:.3f}")
            if gram > GRAM_BOUND_PER_POINT * size:
                failures.append(f"{model.KERNEL_NAMES[kind]} {size}: Gram deviation {gram}")
            if row_sum > 64 * size:
                failures.append(f"{model.KERNEL_NAMES[kind]} {size}: row sum {row_sum}")

    print(f"{'N':>3} {'depth':>5} {'worst / full scale':>19} {'largest stage':>14}")
    for size in (4, 8, 16):
        for depth in (8, 10, 12):
            top = (1 << depth) - 1
            gain = model.forward_gain(size, depth)
            full_scale = gain * top * size
            worst = 0.0
            largest = 0
            for hor, ver in model.MTS_PAIRS:
                mh = model.int_kernel(hor, size)
                mv = model.int_kernel(ver, size)
                for index in range(BLOCKS_PER_CASE):
                    if index % 2:
                        block = rng.integers(-top, top + 1, (size, size))
                    else:
                        k, l = rng.integers(0, size, 2)
                        sign = rng.choice([-1, 1])
                        block = sign * top * np.outer(np.where(mv[k] >= 0, 1, -1),
                                                      np.where(mh[l] >= 0, 1, -1))
                    rows, cols = unclipped_stages(block, hor, ver, depth)
                    largest = max(largest, np.abs(rows).max(), np.abs(cols).max())
                    coef = model.fwd2d(block, hor, ver, depth)
                    error = np.abs(coef - gain * real_2d(block, hor, ver)).max()
                    worst = max(worst, error / full_scale)
            print(f"{size:3} {depth:5} {worst:19.4f} {largest:14}")
            if worst > COEF_BOUND_FRACTION:
                failures.append(f"N {size} depth {depth}: coefficient error {worst:.4f} of full scale")
            if largest > model.COEF_MAX:
                failures.append(f"N {size} depth {depth}: forward stage reaches {largest}")

    if failures:
        for failure in failures:
            print("FAIL", failure)
        return 1
    print("PASS kernel checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
