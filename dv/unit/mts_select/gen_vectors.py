"""Write MTS pair choice vectors, one TU a line, from the Encoder algorithm's rule for M(p)."""

import argparse

import numpy as np

PAIRS = 5
GROUP = 16
COEF_MIN = -32768
COEF_MAX = 32767
SQ = (193, 217, 244, 273, 307, 344)
DEPTHS = (8, 10, 12)


def search_lambda(base_qp):
    return SQ[base_qp % 6] << (base_qp // 6)


def costs(coefficients, lam, depth, size):
    n = size.bit_length() - 1
    shift = depth + n - 5
    result = []
    for pair in range(PAIRS):
        weight = 1 if pair == 0 else 3
        result.append(int(np.abs(coefficients[pair]).sum()) + ((lam * weight) >> shift))
    return result


def choose(cost, mts_en, chroma):
    if not mts_en or chroma:
        return 0
    best = 0
    for pair in range(1, PAIRS):
        if cost[pair] < cost[best]:
            best = pair
    return best


def random_pairs(rng, samples):
    kind = rng.integers(0, 6)
    if kind == 0:
        return rng.integers(COEF_MIN, COEF_MAX + 1, (PAIRS, samples))
    if kind == 1:
        return rng.integers(-40, 41, (PAIRS, samples))
    if kind == 2:
        return np.full((PAIRS, samples), COEF_MIN)
    if kind == 3:
        return np.zeros((PAIRS, samples), dtype=np.int64)
    if kind == 4:
        return rng.choice([COEF_MIN, COEF_MAX, -1, 0, 1], (PAIRS, samples))
    sparse = rng.integers(-3000, 3001, (PAIRS, samples))
    return sparse * (rng.random((PAIRS, samples)) < 0.1)


def shift_sum(rng, values, change):
    """Change the sum of magnitudes of values by change, keeping every sign and the range."""
    values = values.copy()
    for index in rng.permutation(len(values)):
        if change == 0:
            break
        magnitude = abs(int(values[index]))
        limit = 32768 if values[index] <= 0 else COEF_MAX
        step = min(change, limit - magnitude) if change > 0 else max(change, -magnitude)
        magnitude += step
        change -= step
        values[index] = -magnitude if values[index] < 0 else magnitude
    return values if change == 0 else None


def tied_pairs(rng, samples, lam, depth, size):
    """Give a higher pair the cost of a lower one, or one less or one more."""
    pairs = rng.integers(-2000, 2001, (PAIRS, samples))
    low = int(rng.integers(0, PAIRS - 1))
    high = int(rng.integers(low + 1, PAIRS))
    cost = costs(pairs, lam, depth, size)
    target = cost[low] + int(rng.integers(-1, 2))
    bias_high = cost[high] - int(np.abs(pairs[high]).sum())
    adjusted = shift_sum(rng, pairs[high], target - cost[high])
    if adjusted is None or target - bias_high < 0:
        return pairs
    pairs[high] = adjusted
    # Every other pair is made dearer, so the two tied pairs decide the choice.
    for pair in range(PAIRS):
        if pair not in (low, high) and cost[pair] <= cost[low] + 4:
            raised = shift_sum(rng, pairs[pair], cost[low] + 5 - cost[pair])
            if raised is not None:
                pairs[pair] = raised
    return pairs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1500)
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as handle:
        for tu in range(args.count):
            size = int(rng.choice([4, 8, 16]))
            depth = int(rng.choice(DEPTHS))
            top_qp = 51 + 6 * (depth - 8)
            base_qp = int(rng.choice([0, top_qp, int(rng.integers(0, top_qp + 1))]))
            lam = search_lambda(base_qp)
            chroma = int(size == 8 and rng.random() < 0.15)
            mts_en = int(rng.random() < 0.9)
            samples = size * size
            if rng.random() < 0.3:
                pairs = tied_pairs(rng, samples, lam, depth, size)
            else:
                pairs = random_pairs(rng, samples)
            cost = costs(pairs, lam, depth, size)
            pair = choose(cost, mts_en, chroma)
            fields = [tu % 128, size.bit_length() - 3, (depth - 8) // 2, chroma, mts_en, lam]
            # Groups in the order the transform sends them: group g holds samples 16g to 16g + 15
            # of every pair.
            for group in range(samples // GROUP):
                for index in range(PAIRS):
                    fields += [int(v) for v in pairs[index][GROUP * group:GROUP * (group + 1)]]
            fields += cost + [pair]
            handle.write(" ".join(str(v) for v in fields) + "\n")


if __name__ == "__main__":
    main()
