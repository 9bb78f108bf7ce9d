#!/usr/bin/env python3
import argparse
import random

# inputs, reduced size and matrices per block size, from the Decoding process
SIZES = {4: (4, 4, 16), 8: (8, 4, 8), 16: (8, 8, 6)}
OFFSETS = {4: 0, 8: 1024, 16: 2048}
BLOCKS = {4: range(0, 16), 8: range(16, 20), 16: range(20, 21)}


def reduced_block(size, depth, transpose, matrix, top, left, table):
    inputs, reduced, _ = SIZES[size]
    half = inputs // 2
    u = (left[:half] + top[:half]) if transpose else (top[:half] + left[:half])
    v = [u[0] - (1 << (depth - 1))] + [value - u[0] for value in u[1:]]
    base = OFFSETS[size] + matrix * inputs * reduced * reduced
    result = []
    for output in range(reduced * reduced):
        total = 32
        for index in range(inputs):
            weight = table[base + output * inputs + index]
            weight = weight - 256 if weight >= 128 else weight
            total += weight * v[index]
        result.append(min(max(u[0] + (total >> 6), 0), (1 << depth) - 1))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--passes", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("out")
    arguments = parser.parse_args()
    rng = random.Random(arguments.seed)
    lines = [str(arguments.passes)]
    for number in range(arguments.passes):
        depth = (8, 10, 12)[number % 3]
        top_value = (1 << depth) - 1
        if number % 3 == 2:
            table = [rng.choice((0x7F, 0x80)) for _ in range(5120)]
        else:
            table = [rng.randrange(256) for _ in range(5120)]
        boundaries = []
        for block in range(21):
            if number >= 3 and block % 2:
                edge = [rng.choice((0, top_value)) for _ in range(8)]
            else:
                edge = [rng.randrange(top_value + 1) for _ in range(8)]
            boundaries.append((edge[:4], edge[4:]))
        lines.append(f"{depth}")
        lines.append(" ".join(str(value) for value in table))
        for top, left in boundaries:
            lines.append(" ".join(str(value) for value in top + left))
        for size, (_, reduced, matrices) in SIZES.items():
            for block in BLOCKS[size]:
                top, left = boundaries[block]
                for matrix in range(matrices):
                    for transpose in (0, 1):
                        samples = reduced_block(size, depth, transpose, matrix, top, left, table)
                        lines.append(" ".join(str(value) for value in samples))
    with open(arguments.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
