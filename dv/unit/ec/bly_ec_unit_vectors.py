#!/usr/bin/env python3
import argparse
import random

import bly_ec_ref as ref


def random_levels(rng, size, style):
    levels = [[0] * size for _ in range(size)]
    if style == "zero":
        return levels
    density = {"sparse": 0.08, "medium": 0.35, "dense": 0.9, "noise": 1.0}[style]
    for y in range(size):
        for x in range(size):
            if rng.random() < density * (1.0 if style in ("dense", "noise") else 1.0 / (1 + x + y)):
                if style == "noise":
                    magnitude = rng.choice([1, 2, 3, 5, 9, 40, 300, 4000, 32767])
                else:
                    magnitude = rng.choice([1, 1, 1, 2, 2, 3, 4, 5, 7, 12, 30])
                levels[y][x] = magnitude if rng.random() < 0.5 else -magnitude
    return levels


def random_ctu(rng, frame, style, partition=None):
    split16 = rng.random() < 0.6
    split8 = [rng.random() < 0.5 for _ in range(4)] if split16 else [False] * 4
    if partition == "4x4":
        split16, split8 = True, [True] * 4
    elif partition == "16x16":
        split16, split8 = False, [False] * 4
    modes = {}
    for block in range(16):
        mip = frame["mip_en"] and rng.random() < 0.3
        if mip:
            modes[block] = (1, rng.getrandbits(1), rng.randrange(6))
        else:
            modes[block] = (0, 0, rng.choice([0, 1, 1, 10, 26, rng.randrange(35)]))
    for start, size in ref.cu_list(split16, split8):
        if modes[start][0]:
            limit = {4: 16, 8: 8, 16: 6}[size]
            modes[start] = (1, modes[start][1], rng.randrange(limit))
    mts = {block: (rng.randrange(5) if frame["mts_en"] else 0) for block in range(16)}
    luma = [[0] * 16 for _ in range(16)]
    for start, size in ref.cu_list(split16, split8):
        bx, by = ref.zorder_xy(start)
        tu = random_levels(rng, size, style if partition or rng.random() < 0.8 else "zero")
        for y in range(size):
            for x in range(size):
                luma[4 * by + y][4 * bx + x] = tu[y][x]
    return {
        "qp": rng.randrange(76),
        "split16": int(split16),
        "split8": [int(v) for v in split8],
        "modes": modes,
        "mts": mts,
        "chroma_mode": rng.randrange(5),
        "luma": luma,
        "cb": random_levels(rng, 8, style if rng.random() < 0.7 else "zero"),
        "cr": random_levels(rng, 8, style if rng.random() < 0.7 else "zero"),
        "fallback": [rng.randint(-128, 128) for _ in range(6)],
    }


def heavy_ctu(rng, frame, qp_pred, left_modes, magnitudes):
    """A 16x16 CU whose bins need 400 to 432 coder groups, the worst case the commit keeps."""
    for _ in range(4000):
        ctu = random_ctu(rng, frame, "zero", "16x16")
        ctu["cb"] = [[0] * 8 for _ in range(8)]
        ctu["cr"] = [[0] * 8 for _ in range(8)]
        density = rng.uniform(0.05, 1.0)
        for y in range(16):
            for x in range(16):
                if rng.random() < density:
                    magnitude = rng.choice(magnitudes)
                    ctu["luma"][y][x] = magnitude if rng.random() < 0.5 else -magnitude
        bins, _, _ = ref.binarize_ctu(ctu, frame, qp_pred, left_modes)
        if 400 <= len(ref.make_groups(bins)) <= 432:
            return ctu
    raise RuntimeError("no CTU in the group range")


def level_text(rows):
    return " ".join(f"{v & 0xFFFF:04x}" for row in rows for v in row)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--slices", type=int, default=6)
    parser.add_argument("--worst", action="store_true",
                        help="slices led by the worst CTUs the commit keeps")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = [f"slices {args.slices}"]
    for slice_index in range(args.slices):
        # The first slice holds the directed CTUs: fully 4x4-split textured CTUs at 3 bpp, whose
        # context-coded bins meet the 768 limit, and a 16x16 CU of noise.
        directed = slice_index == 0 and not args.worst
        width = 4 if directed else 6 if args.worst else rng.randint(1, 6)
        frame = {
            "chroma_420": rng.random() < 0.75,
            "mip_en": rng.random() < 0.5,
            "mts_en": rng.random() < 0.5,
            "dq_en": rng.random() < 0.5,
            "bpp16": rng.choice([16, 24, 32, 48]),
        }
        if directed or args.worst:
            frame.update(chroma_420=True, mts_en=True, bpp16=48)
        lines.append(f"slice {width} {int(frame['chroma_420'])} {int(frame['mip_en'])} "
                     f"{int(frame['mts_en'])} {int(frame['dq_en'])} {frame['bpp16']} "
                     f"{slice_index & 1}")
        budget = frame["bpp16"] * 16 * width
        fallback_cost = ref.fallback_cost(frame["chroma_420"])
        states_history = [list(ref.INITIAL), list(ref.INITIAL)]
        counts_history = []
        bits_history = []
        encoder = ref.Encoder()
        previous_bound = 0
        qp_pred = ref.QP_PRED_START
        left_modes = None
        for k in range(width):
            style = rng.choice(["zero", "sparse", "medium", "medium", "dense", "noise"])
            partition = None
            if directed:
                style, partition = [("dense", "4x4"), ("medium", "4x4"), ("noise", "16x16"),
                                    ("sparse", "16x16")][k]
            ctu = random_ctu(rng, frame, style, partition)
            if args.worst:
                # CTUs that fill the coder with context-coded bins, with a mix, and with bypass bins.
                ctu = random_ctu(rng, frame, "zero", "16x16")
                if k == 0:
                    magnitudes = [[1, 1, 1, 2, 2, 3, 5], [40, 300, 4000], [32767]][slice_index % 3]
                    ctu = heavy_ctu(rng, frame, qp_pred, left_modes, magnitudes)
            if k >= 2:
                states_history.append(ref.update_states(states_history[k - 1], counts_history[k - 2]))
            states = states_history[k]
            bins, nctx, right = ref.binarize_ctu(ctu, frame, qp_pred, left_modes)
            groups = ref.make_groups(bins)
            cycles = len(groups) + ref.CODER_OVERHEAD
            bound = ref.ctu_bound(bins, states)
            exact = sum(bits_history[:k - 1]) if k >= 2 else 0
            margin = budget - ref.T_BITS - (width - 1 - k) * fallback_cost - previous_bound - exact
            normal = cycles <= ref.C_MAX and nctx <= ref.CTX_LIMIT and bound <= margin
            counts = [[0, 0] for _ in range(ref.NUM_CONTEXTS)]
            if normal:
                for ctx_id, b in bins:
                    if ctx_id is not None:
                        counts[ctx_id][b] += 1
                coded = bins
                previous_bound = bound
                qp_pred = ctu["qp"]
                left_modes = right
            else:
                coded = ref.fallback_bins(ctu["fallback"], frame["chroma_420"])
                previous_bound = fallback_cost
                left_modes = [1, 1, 1, 1]
            counts_history.append(counts)
            start = encoder.t
            for ctx_id, b in coded:
                if ctx_id is None:
                    encoder.bypass(b)
                else:
                    encoder.ctx(b, states[ctx_id])
            bits_history.append(encoder.t - start)
            assert encoder.t - start < (bound if normal else fallback_cost)

            split8_bits = sum(v << i for i, v in enumerate(ctu["split8"]))
            lines.append(f"ctu {ctu['qp']} {ctu['split16']} {split8_bits} {ctu['chroma_mode']}")
            lines.append(" ".join(f"{m[0]} {m[1]} {m[2]}" for m in
                                  (ctu["modes"][b] for b in range(16))))
            lines.append(" ".join(str(ctu["mts"][b]) for b in range(16)))
            lines.append(" ".join(str(v & 0x3FF) for v in ctu["fallback"]))
            lines.append(level_text(ctu["luma"]))
            lines.append(level_text(ctu["cb"]))
            lines.append(level_text(ctu["cr"]))
            lines.append(f"expect {0 if normal else 1} {bound if normal else fallback_cost} "
                         f"{nctx} {cycles} {len(groups)}")
        payload = encoder.terminate()
        lines.append(f"payload {len(payload)}")
        lines.append(" ".join(f"{b:02x}" for b in payload) if payload else "-")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
