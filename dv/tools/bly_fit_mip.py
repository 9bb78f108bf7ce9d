#!/usr/bin/env python3
import argparse
import pathlib

import numpy as np

# inputs per block, reduced size and matrices per block size, from the Decoding process
SIZES = {4: (4, 4, 16), 8: (8, 4, 8), 16: (8, 8, 6)}
TABLE_BYTES = 5120
OFFSETS = {4: 0, 8: 1024, 16: 2048}
ITERATIONS = 10
RIDGE = 1e-3


def read_luma(path):
    data = path.read_bytes()
    fields = []
    position = 0
    while len(fields) < 4:
        while data[position:position + 1].isspace():
            position += 1
        if data[position:position + 1] == b"#":
            position = data.index(b"\n", position) + 1
            continue
        end = position
        while not data[end:end + 1].isspace():
            end += 1
        fields.append(data[position:end].decode("ascii"))
        position = end
    position += 1
    if fields[0] != "P5":
        raise SystemExit(f"{path}: not a binary PGM")
    width, height, maxval = (int(value) for value in fields[1:])
    dtype = ">u2" if maxval > 255 else np.uint8
    picture = np.frombuffer(data[position:], dtype=dtype, count=width * height).reshape(height, width)
    depth = maxval.bit_length()
    return picture[:height * 2 // 3].astype(np.int64), depth


def boundary(samples, inputs):
    groups = samples.reshape(inputs // 2, -1)
    count = groups.shape[1]
    return (groups.sum(axis=1) + count // 2) >> (count.bit_length() - 1)


# One row per block and orientation: the input vector v, u[0] and the reduced target.
def collect(images, size):
    inputs, reduced, _ = SIZES[size]
    step = size // reduced
    rows = {False: [], True: []}
    scales = []
    for luma, depth in images:
        height, width = luma.shape
        for y0 in range(size, height - size + 1, size):
            for x0 in range(size, width - size + 1, size):
                block = luma[y0:y0 + size, x0:x0 + size]
                top = boundary(luma[y0 - 1, x0:x0 + size], inputs)
                left = boundary(luma[y0:y0 + size, x0 - 1], inputs)
                target = block[step - 1::step, step - 1::step]
                scales.append(1 << (depth - 8))
                for transpose in (False, True):
                    u = np.concatenate((left, top) if transpose else (top, left))
                    v = u - u[0]
                    v[0] = u[0] - (1 << (depth - 1))
                    t = (target.T if transpose else target).reshape(-1) - u[0]
                    rows[transpose].append((v, t))
    v = {key: np.array([row[0] for row in value], dtype=float) for key, value in rows.items()}
    t = {key: np.array([row[1] for row in value], dtype=float) for key, value in rows.items()}
    return v, t, np.array(scales, dtype=float)


def solve(v, t):
    gram = v.T @ v + RIDGE * np.eye(v.shape[1]) * max(1.0, np.trace(v.T @ v) / v.shape[1])
    return np.linalg.solve(gram, v.T @ t)


def quantize(weights):
    return np.clip(np.rint(weights * 64), -128, 127).astype(np.int64)


def predict(v, weights):
    return np.floor((32 + v @ quantize(weights)) / 64)


# Each block takes the matrix and orientation that predicts it best, as the search does, and
# each matrix is refitted on the blocks it won. The first split is by orientation angle.
def fit(v, t, scales, matrices):
    blocks = v[False].shape[0]
    half = v[False].shape[1] // 2
    angle = np.arctan2(v[False][:, half:].mean(axis=1), v[False][:, 1:half].mean(axis=1) + 1e-9)
    order = np.argsort(angle, kind="stable")
    assignment = np.empty(blocks, dtype=int)
    assignment[order] = np.arange(blocks) * matrices // blocks
    transposed = np.zeros(blocks, dtype=bool)
    weights = None
    for _ in range(ITERATIONS):
        weights = []
        for matrix in range(matrices):
            chosen = assignment == matrix
            if not chosen.any():
                chosen = np.ones(blocks, dtype=bool)
            rows_v = np.where(transposed[chosen, None], v[True][chosen], v[False][chosen])
            rows_t = np.where(transposed[chosen, None], t[True][chosen], t[False][chosen])
            weights.append(solve(rows_v, rows_t))
        errors = np.stack([
            np.stack([np.abs(predict(v[key], w) - t[key]).sum(axis=1) / scales for key in (False, True)])
            for w in weights
        ])
        best = errors.reshape(matrices * 2, blocks).argmin(axis=0)
        assignment, transposed = best // 2, (best % 2).astype(bool)
    cost = errors.reshape(matrices * 2, blocks).min(axis=0).sum()
    baseline = (np.abs(t[False]).sum(axis=1) / scales).sum()
    return [quantize(w) for w in weights], cost, baseline, blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--manifest", type=pathlib.Path, required=True)
    parser.add_argument("--images", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    arguments = parser.parse_args()
    names = []
    for line in arguments.manifest.read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields:
            names.append(fields[0])
    images = [read_luma(arguments.images / f"{name}.pgm") for name in names]
    table = np.zeros(TABLE_BYTES, dtype=np.int64)
    summary = []
    for size, (inputs, reduced, matrices) in SIZES.items():
        v, t, scales = collect(images, size)
        weights, cost, baseline, blocks = fit(v, t, scales, matrices)
        for matrix, w in enumerate(weights):
            start = OFFSETS[size] + matrix * inputs * reduced * reduced
            table[start:start + inputs * reduced * reduced] = w.T.reshape(-1)
        samples = blocks * reduced * reduced
        summary.append(f"{size}x{size}: {blocks} blocks, mean absolute error of the reduced block "
                       f"{cost / samples:.2f} against {baseline / samples:.2f} for u[0] alone, "
                       "in 8-bit units")
    data = (table & 0xFF).astype(np.uint32)
    words = data[0::4] | data[1::4] << 8 | data[2::4] << 16 | data[3::4] << 24
    lines = [
        "# MIP weight table generated by dv/tools/bly_fit_mip.py from the luma of the images in",
        f"# {arguments.manifest.as_posix()}, fitted by least squares. Do not edit.",
        "# One 32-bit word per line, word k holds table bytes 4k to 4k + 3 with byte 4k in bits 7:0.",
    ]
    lines += [f"# {line}" for line in summary]
    lines += [f"{word:08x}" for word in words]
    arguments.out.write_text("\n".join(lines) + "\n")
    for line in summary:
        print(line)


if __name__ == "__main__":
    main()
