#!/usr/bin/env python3
import argparse
import random

import bly_ec_ref as ref


def record_word(ctx_bins, bypass):
    ctx_count = len(ctx_bins)
    ids = [c for c, _ in ctx_bins] + [0] * (2 - ctx_count)
    bins = [b for _, b in ctx_bins] + [0] * (2 - ctx_count)
    bypass_bins = 0
    for i, b in enumerate(bypass):
        bypass_bins |= b << (7 - i)
    return (ctx_count << 28) | (bins[1] << 27) | (bins[0] << 26) | (ids[1] << 19) | \
        (ids[0] << 12) | (len(bypass) << 8) | bypass_bins


def random_ctu(rng, states, style):
    bins = []
    target = rng.choice([1, 5, 40, 200, 431]) if style == "mixed" else 431
    sharp = [c for c in range(ref.NUM_CONTEXTS) if ref.lps_index(states[c]) == 0] or [0]
    while True:
        if style == "runs":
            # A q = 0 LPS leaves range 256, so bypass ones pass straight into long runs of ones
            # that a later LPS can carry into.
            ctx_id = rng.choice(sharp)
            bins.append((ctx_id, 1 - ref.mps(states[ctx_id])))
            bins += [(None, 1) for _ in range(rng.randint(8, 300))]
            for _ in range(rng.randint(1, 3)):
                ctx_id = rng.randrange(ref.NUM_CONTEXTS)
                bins.append((ctx_id, rng.getrandbits(1)))
        elif rng.random() < (0.3 if style != "bypass" else 0.05):
            bins += [(None, rng.getrandbits(1)) for _ in range(rng.randint(1, 12))]
        else:
            for _ in range(rng.randint(1, 6)):
                ctx_id = rng.randrange(ref.NUM_CONTEXTS)
                s = states[ctx_id]
                lps_rate = 0.5 if style == "lps" else (ref.lps_index(s) + 0.5) / 128
                b = ref.mps(s) ^ (1 if rng.random() < lps_rate else 0)
                bins.append((ctx_id, b))
        if len(ref.make_groups(bins)) >= target:
            break
    groups = ref.make_groups(bins)
    while len(groups) > target:
        bins.pop()
        groups = ref.make_groups(bins)
    return bins, groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--slices", type=int, default=6)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = [f"slices {args.slices}"]
    for slice_index in range(args.slices):
        ctus = rng.randint(1, 5)
        lines.append(f"slice {ctus} {slice_index & 1}")
        encoder = ref.Encoder()
        for _ in range(ctus):
            states = [rng.choice([0, 1, 63, 64, 126, 127, rng.randrange(128)])
                      for _ in range(ref.NUM_CONTEXTS)]
            style = rng.choice(["mixed", "mixed", "lps", "bypass", "runs"])
            bins, groups = random_ctu(rng, states, style)
            start = encoder.t
            for ctx_id, b in bins:
                if ctx_id is None:
                    encoder.bypass(b)
                else:
                    encoder.ctx(b, states[ctx_id])
            lines.append(f"ctu {len(groups)}")
            lines.append(" ".join(f"{s:02x}" for s in states))
            lines += [f"{record_word(c, b):08x}" for c, b in groups]
            lines.append(f"bits {encoder.t - start}")
        payload = encoder.terminate()
        lines.append(f"payload {len(payload)}")
        lines.append(" ".join(f"{b:02x}" for b in payload) if payload else "-")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
