#!/usr/bin/env python3
"""Reference vectors for the search and decide unit test, written from the Encoder algorithm,
the Decoding process and the Bitstream specification. Usage:
    bly_decide_ref.py --seed N --out FILE [--ctus N] [--worst] [--dq] [--mts] [--mip all|some]
With --mip the MIP table goes to FILE.table, one 32-bit word of four bytes per line.
"""

import argparse
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "pred"))
import pred_model  # noqa: E402

RECORD_WORDS = 576
WORD_DEPTH = 0
WORD_QP = 1
WORD_BASE_QP = 2
WORD_FLAGS = 3
WORD_LUMA = 4
WORD_LEFT = 260
WORD_ABOVE = 276
WORD_STATES = 324
WORD_COMPLEXITY = 452
WORD_CAND_COST = 453
WORD_SPLIT16 = 474
WORD_SPLIT8 = 475
WORD_DISTORTION = 476
WORD_RATE = 497
WORD_DQ = 518
WORD_DISTORTION_HIGH = 519
WORD_MTS = 540
WORD_MIP = 541
WORD_MODE = 544
HEADER_TABLE = 1
MIP_TABLE_BYTES = 5120

NUM_CONTEXTS = 128
CTX_SPLIT16 = 2
CTX_SPLIT8 = 3
CTX_CBF_LUMA = 9
CTX_SIG_LUMA = 48
CTX_GT1_LUMA = 93
CTX_PAR_LUMA = 105
CTX_GT3_LUMA = 111

MODE_BITS_DC = 3
MODE_DC = 1
SEARCH_LAMBDA_BASE = [193, 217, 244, 273, 307, 344]
LAMBDA_FRAC = 8

BLOCK_16X16 = 20
BLOCK_ORDER = [20, 16, 17, 18, 19] + list(range(16))


# BIN COSTS
def rlps(q, j):
    return ((2 * q + 1) * (288 + 64 * j) + 128) >> 8


def bound16(q, is_lps):
    worst = 0
    for rng in range(256, 511):
        lps = rlps(q, (rng >> 6) & 3)
        sub = lps if is_lps else rng - lps
        bits = 0
        while rng**16 > (sub**16) << bits:
            bits += 1
        worst = max(worst, bits)
    return worst


BOUND = [[bound16(q, 0), bound16(q, 1)] for q in range(64)]


def cost(states, ctx, value):
    s = states[ctx]
    mps = 1 if s >= 64 else 0
    q = min(s, 127 - s)
    return BOUND[q][0 if value == mps else 1]


# GEOMETRY
def geometry(block):
    if block == BLOCK_16X16:
        return 0, 0, 16
    if block >= 16:
        z = (block - 16) * 4
        size = 8
    else:
        z = block
        size = 4
    x = ((z >> 2) & 1) * 8 + (z & 1) * 4
    y = ((z >> 3) & 1) * 8 + ((z >> 1) & 1) * 4
    return x, y, size


def unit_z(ux, uy):
    return ((uy >> 1) << 3) | ((ux >> 1) << 2) | ((uy & 1) << 1) | (ux & 1)


# REFERENCES AND DC PREDICTION (Decoding process, reference gathering and DC)
def references(ctu, block):
    """Samples and availability at (x0 + i, y0 - 1), (x0 - 1, y0 + i) and the corner."""
    x0, y0, size = geometry(block)
    luma, left, above = ctu["luma"], ctu["left"], ctu["above"]
    own_z = unit_z(x0 >> 2, y0 >> 2)
    top = [None] * (2 * size)
    side = [None] * (2 * size)
    for i in range(2 * size):
        column = x0 + i
        if y0 == 0:
            if ctu["above_available"] and (column < 16 or not ctu["last_col"]):
                top[i] = above[16 + column]
        elif column < 16 and unit_z(column >> 2, (y0 - 1) >> 2) < own_z:
            top[i] = luma[(y0 - 1) * 16 + column]
        row = y0 + i
        if row < 16:
            if x0 == 0:
                if ctu["left_available"]:
                    side[i] = left[row]
            elif unit_z((x0 - 1) >> 2, row >> 2) < own_z:
                side[i] = luma[row * 16 + x0 - 1]
    return top, side


def corner_reference(ctu, block):
    x0, y0, _ = geometry(block)
    if y0 == 0:
        if ctu["above_available"] and (x0 > 0 or ctu["left_available"]):
            return ctu["above"][15 + x0]
        return None
    if x0 == 0:
        return ctu["left"][y0 - 1] if ctu["left_available"] else None
    return ctu["luma"][(y0 - 1) * 16 + x0 - 1]


def substituted(ctu, block, depth_bits):
    """Reference samples after substitution: (above, left, corner) lists of 2N, 2N and 1."""
    x0, y0, size = geometry(block)
    top, side = references(ctu, block)
    corner = corner_reference(ctu, block)
    order = [side[y] for y in range(2 * size - 1, -1, -1)] + [corner] + top
    if all(v is None for v in order):
        order = [1 << (depth_bits - 1)] * len(order)
    else:
        first = next(v for v in order if v is not None)
        previous = first
        for i, value in enumerate(order):
            if value is None:
                order[i] = previous
            previous = order[i]
    left = order[:2 * size][::-1]
    corner = order[2 * size]
    above = order[2 * size + 1:]
    return above, left, corner


def dc_prediction(ctu, block, depth_bits):
    _, _, size = geometry(block)
    above, left, _ = substituted(ctu, block, depth_bits)
    n = int(math.log2(size))
    dc = (size + sum(above[:size]) + sum(left[:size])) >> (n + 1)
    pred = [[dc] * size for _ in range(size)]
    pred[0][0] = (left[0] + 2 * dc + above[0] + 2) >> 2
    for x in range(1, size):
        pred[0][x] = (above[x] + 3 * dc + 2) >> 2
    for y in range(1, size):
        pred[y][0] = (left[y] + 3 * dc + 2) >> 2
    return pred


def mip_prediction(ctu, block, depth_bits, mode, table):
    """MIP prediction of the Decoding process from the substituted, unsmoothed references."""
    _, _, size = geometry(block)
    above, left, _ = substituted(ctu, block, depth_bits)
    pred = pred_model.mip_predict(size, depth_bits, (mode >> 6) & 1, mode & 63, above, left, table)
    return [[int(pred[y][x]) for x in range(size)] for y in range(size)]


def mode_bits(mode, size):
    """Search's mode bit estimate b(m) of a DC or MIP mode."""
    if mode & 128:
        return 6 if size == 4 else 5
    return MODE_BITS_DC


# HADAMARD
def hadamard(n):
    h = [[1]]
    while len(h) < n:
        h = [row + row for row in h] + [row + [-v for v in row] for row in h]
    return h


H4 = hadamard(4)
H8 = hadamard(8)


def transform2(h, block):
    n = len(h)
    rows = [[sum(h[k][j] * block[i][j] for j in range(n)) for k in range(n)] for i in range(n)]
    return [[sum(h[k][i] * rows[i][j] for i in range(n)) for j in range(n)] for k in range(n)]


def satd4(residual):
    coefs = transform2(H4, residual)
    return (sum(abs(v) for row in coefs for v in row) + 1) >> 1


def satd8(residual):
    coefs = transform2(H8, residual)
    return (sum(abs(v) for row in coefs for v in row) + 2) >> 2


def sub_block(plane, x0, y0, size):
    return [[plane[(y0 + y) * 16 + x0 + x] for x in range(size)] for y in range(size)]


def satd_block(ctu, block, prediction):
    x0, y0, size = geometry(block)
    original = sub_block(ctu["luma"], x0, y0, size)
    residual = [[original[y][x] - prediction[y][x] for x in range(size)] for y in range(size)]
    if size == 4:
        return satd4(residual)
    total = 0
    for qy in range(0, size, 8):
        for qx in range(0, size, 8):
            total += satd8([row[qx:qx + 8] for row in residual[qy:qy + 8]])
    return total


def complexity(ctu):
    total = 0
    for by in range(0, 16, 4):
        for bx in range(0, 16, 4):
            coefs = transform2(H4, sub_block(ctu["luma"], bx, by, 4))
            total += (sum(abs(v) for row in coefs for v in row) - abs(coefs[0][0]) + 1) >> 1
    return total


def search_lambda(qp):
    return SEARCH_LAMBDA_BASE[qp % 6] << (qp // 6)


# TRANSFORMS AND QUANTIZATION (Decoding process)
COS_TABLE = [64, 90, 89, 87, 83, 80, 75, 70, 64, 57, 50, 43, 36, 25, 18, 9, 0]


def dct2_entry(size, k, n):
    phase = ((2 * n + 1) * k * (64 // (4 * size))) % 64
    if phase <= 16:
        return COS_TABLE[phase]
    if phase <= 32:
        return -COS_TABLE[32 - phase]
    if phase <= 48:
        return -COS_TABLE[phase - 32]
    return COS_TABLE[64 - phase]


def dct2_matrix(size):
    return [[dct2_entry(size, k, n) for n in range(size)] for k in range(size)]


def clip(lo, hi, value):
    return max(lo, min(hi, value))


def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def forward_transform(residual, size, depth_bits):
    matrix = dct2_matrix(size)
    log2 = int(math.log2(size))
    first = log2 + depth_bits - 9
    second = log2 + 6
    rows = [[clip(-32768, 32767,
                  round_shift(sum(matrix[k][n] * residual[y][n] for n in range(size)), first))
             for k in range(size)] for y in range(size)]
    return [[clip(-32768, 32767,
                  round_shift(sum(matrix[v][y] * rows[y][u] for y in range(size)), second))
             for u in range(size)] for v in range(size)]


QUANT_SCALE = [26214, 23302, 20560, 18396, 16384, 14564]
DEQUANT_SCALE = [40, 45, 51, 57, 64, 72]


def quantize(coefs, size, qp, depth_bits):
    shift = 29 + qp // 6 - depth_bits - int(math.log2(size))
    offset = 171 << (shift - 9)
    levels = []
    for row in coefs:
        out = []
        for c in row:
            level = (abs(c) * QUANT_SCALE[qp % 6] + offset) >> shift
            level = min(level, 32767)
            out.append(-level if c < 0 else level)
        levels.append(out)
    return levels


def dequantize(levels, size, qp, depth_bits):
    t = depth_bits + int(math.log2(size)) - 9
    return [[clip(-32768, 32767,
                  (level * DEQUANT_SCALE[qp % 6] * (1 << (qp // 6)) + (1 << (t - 1))) >> t)
             for level in row] for row in levels]


# DEPENDENT QUANTIZATION (Decoding process, dependent dequantization; Encoder algorithm, Trellis)
NEXT_STATE = [[0, 2], [2, 0], [1, 3], [3, 1]]
LEVEL_MAX = 32767


def dq_value(level, state, size, qp, depth_bits):
    """Dequantized value of a signed level coded in a state."""
    q = qp + 1
    t = depth_bits + int(math.log2(size)) - 8
    multiple = 2 * abs(level) - (1 if state >= 2 and level != 0 else 0)
    multiple = -multiple if level < 0 else multiple
    return clip(-32768, 32767,
                (multiple * DEQUANT_SCALE[q % 6] * (1 << (q // 6)) + (1 << (t - 1))) >> t)


def dequantize_dq(levels, states, size, qp, depth_bits):
    return [[dq_value(levels[y][x], states[y][x], size, qp, depth_bits) for x in range(size)]
            for y in range(size)]


def coded_states(levels, size):
    """State in which every position is coded, walking from the last scan index down."""
    states = [[0] * size for _ in range(size)]
    state = 0
    for x, y in reversed(scan_order(size)):
        states[y][x] = state
        state = NEXT_STATE[state][abs(levels[y][x]) & 1]
    return states


def trellis(states_ctx, coefs, size, qp, depth_bits, lam):
    n = int(math.log2(size))
    q = qp + 1
    shift_k = 2 * (depth_bits + n - 15)
    k_plus = max(shift_k, 0)
    k_minus = max(-shift_k, 0)
    remainder_unit = (lam << k_minus) >> LAMBDA_FRAC
    order = scan_order(size)
    # per state: (cost, path of levels) with the tie rule of the Encoder algorithm
    nodes = [(0, None, None)] + [None] * 3
    history = []
    for x, y in reversed(order):
        magnitude = abs(coefs[y][x])
        steps = (magnitude * QUANT_SCALE[q % 6]) >> (28 + q // 6 - depth_bits - n)
        pc = position_class(x, y)
        following = [None] * 4
        for state in range(4):
            if nodes[state] is None:
                continue
            base = steps >> 1 if state < 2 else (steps + 1) >> 1
            seen = []
            for candidate in (0, base, base + 1):
                level = min(candidate, LEVEL_MAX)
                if level in seen:
                    continue
                seen.append(level)
                error = magnitude - dq_value(level, state, size, qp, depth_bits)
                branch = (error * error) << k_plus
                branch += ((lam * rho0_state(states_ctx, state, pc, level)) << k_minus) >> 12
                if level >= 4:
                    branch += remainder_bins((level - 4) >> 1) * remainder_unit
                total = nodes[state][0] + branch
                target = NEXT_STATE[state][level & 1]
                held = following[target]
                if (held is None or total < held[0] or
                        (total == held[0] and (state < held[1] or
                                               (state == held[1] and level < held[2])))):
                    following[target] = (total, state, level)
        history.append(following)
        nodes = following
    best = min((nodes[state][0], state) for state in range(4) if nodes[state] is not None)[1]
    levels = [[0] * size for _ in range(size)]
    state = best
    for (x, y), step in zip(order, reversed(history)):
        _, previous, level = step[state]
        levels[y][x] = -level if coefs[y][x] < 0 else level
        state = previous
    return levels


# RATE (Encoder algorithm, rate estimate and rate terms)
def diagonal_order(side):
    order = []
    for d in range(2 * side - 1):
        for x in range(side):
            y = d - x
            if 0 <= y < side:
                order.append((x, y))
    return order


def scan_order(size):
    positions = []
    for gx, gy in diagonal_order(size // 4):
        for x, y in diagonal_order(4):
            positions.append((4 * gx + x, 4 * gy + y))
    return positions


def position_class(x, y):
    if x + y < 2:
        return 0
    if x + y < 5:
        return 1
    return 2


def remainder_bins(value):
    if value < 4:
        return value + 1
    value -= 4
    k = 1
    ones = 0
    while value >= (1 << k):
        value -= 1 << k
        k += 1
        ones += 1
    return 4 + ones + 1 + k


def rho0_state(states, state, pc, level):
    d = max(0, state - 1)
    e = state >> 1
    sig = CTX_SIG_LUMA + 9 * d + 3 * pc
    gt1 = CTX_GT1_LUMA + 4 * e
    if level == 0:
        return cost(states, sig, 0)
    if level == 1:
        return cost(states, sig, 1) + cost(states, gt1, 0) + 16
    total = cost(states, sig, 1) + cost(states, gt1, 1) + cost(states, CTX_PAR_LUMA, level & 1)
    return total + 16 + cost(states, CTX_GT3_LUMA, 1 if level >= 4 else 0)


def rho(states, pc, level, state=0):
    total = rho0_state(states, state, pc, level)
    if level >= 4:
        total += 16 * remainder_bins((level - 4) >> 1)
    return total


def residual_rate(states, levels, size, dq=False):
    size_class = {4: 0, 8: 1, 16: 2}[size]
    cbf = CTX_CBF_LUMA + size_class
    order = scan_order(size)
    last = -1
    for index, (x, y) in enumerate(order):
        if levels[y][x] != 0:
            last = index
    if last < 0:
        return cost(states, cbf, 0)
    total = cost(states, cbf, 1) + 32 * int(math.log2(size))
    lx, ly = order[last]
    total -= cost(states, CTX_SIG_LUMA + 3 * position_class(lx, ly), 1)
    state = 0
    for index in range(last, -1, -1):
        x, y = order[index]
        level = abs(levels[y][x])
        total += rho(states, position_class(x, y), level, state if dq else 0)
        state = NEXT_STATE[state][level & 1]
    return total


def decide_lambda(qp):
    """Lambda with 8 fractional bits, rounded, as the Decoding process defines it."""
    return int(math.floor(0.57 * 2 ** ((qp - 12) / 3) * 256 + 0.5))


# ONE CTU
def encode_ctu(ctu, table):
    depth_bits = ctu["depth_bits"]
    qp = ctu["qp"]
    states = ctu["states"]
    lam = decide_lambda(qp)
    result = {"cand_cost": [0] * 21, "distortion": [0] * 21, "rate": [0] * 21}
    result["complexity"] = complexity(ctu)
    dc_bits = (search_lambda(ctu["base_qp"]) * MODE_BITS_DC) >> 10
    block_cost = [0] * 21
    for block in range(21):
        x0, y0, size = geometry(block)
        prediction = dc_prediction(ctu, block, depth_bits)
        result["cand_cost"][block] = satd_block(ctu, block, prediction) + dc_bits
        mode = ctu["modes"][block]
        if mode & 128:
            prediction = mip_prediction(ctu, block, depth_bits, mode, table)
        original = sub_block(ctu["luma"], x0, y0, size)
        residual = [[original[y][x] - prediction[y][x] for x in range(size)] for y in range(size)]
        coefs = forward_transform(residual, size, depth_bits)
        if ctu["dq"]:
            levels = trellis(states, coefs, size, qp, depth_bits, lam)
            dequantized = dequantize_dq(levels, coded_states(levels, size), size, qp, depth_bits)
        else:
            levels = quantize(coefs, size, qp, depth_bits)
            dequantized = dequantize(levels, size, qp, depth_bits)
        # Encoder algorithm, candidate price: distortion of the dequantized coefficients
        distortion = sum((coefs[y][x] - dequantized[y][x]) ** 2
                         for y in range(size) for x in range(size))
        scale = 12 + 2 * (depth_bits + int(math.log2(size)) - 15)
        rate = residual_rate(states, levels, size, ctu["dq"])
        # Encoder algorithm, rate estimate: 16 x mb(0) for the MTS index of a coded TU
        if ctu["mts"] and any(v != 0 for row in levels for v in row):
            rate += 16
        result["distortion"][block] = distortion
        result["rate"][block] = rate
        block_cost[block] = (distortion << scale) + lam * (16 * mode_bits(mode, size) + rate)

    split8 = 0
    quadrant_cost = []
    for q in range(4):
        keep = block_cost[16 + q] + lam * cost(states, CTX_SPLIT8, 0)
        split = sum(block_cost[4 * q:4 * q + 4]) + lam * cost(states, CTX_SPLIT8, 1)
        if split < keep:
            split8 |= 1 << q
        quadrant_cost.append(min(split, keep))
    keep16 = block_cost[20] + lam * cost(states, CTX_SPLIT16, 0)
    split16 = sum(quadrant_cost) + lam * cost(states, CTX_SPLIT16, 1) < keep16
    result["split16"] = int(split16)
    result["split8"] = split8 if split16 else 0
    return result


# STIMULUS
def make_ctu(rng, index, count, worst, dq=False, mts=False, mip=None):
    depth_code = 2 if worst else rng.choice([0, 0, 1, 2])
    depth_bits = 8 + 2 * depth_code
    top = (1 << depth_bits) - 1
    kind = "noise" if worst else rng.choice(["flat", "gradient", "noise", "edge", "checker", "full"])
    base = rng.randint(0, top)
    luma = []
    for y in range(16):
        for x in range(16):
            if kind == "flat":
                value = base + rng.randint(-2, 2)
            elif kind == "gradient":
                value = base + (x * 3 + y * 5) * (top // 255 + 1)
            elif kind == "noise":
                value = rng.randint(0, top)
            elif kind == "edge":
                value = top if x + 2 * y > 20 else base // 4
            elif kind == "checker":
                value = top if ((x >> 2) + (y >> 2)) & 1 else 0
            else:
                value = top if (x * y) % 3 else 0
            luma.append(clip(0, top, value))
    ctu = {
        "depth_code": depth_code,
        "depth_bits": depth_bits,
        "qp": 0 if worst else rng.randint(0, 51 + 6 * (depth_bits - 8)),
        "dq": dq,
        "base_qp": rng.randint(0, 51 + 6 * (depth_bits - 8)),
        "above_available": rng.random() < 0.7,
        "left_available": index > 0 and rng.random() < 0.9,
        "last_col": index == count - 1,
        "luma": luma,
        "left": [rng.randint(0, top) for _ in range(16)],
        "above": [rng.randint(0, top) for _ in range(48)],
    }
    # With dependent quantization the first CTUs take the QP edges of their bit depth.
    if dq and not worst and index < 4:
        ctu["qp"] = [0, 51 + 6 * (depth_bits - 8), 1, 50 + 6 * (depth_bits - 8)][index]
    if rng.random() < 0.3:
        ctu["states"] = [64] * NUM_CONTEXTS
    else:
        ctu["states"] = [rng.randint(0, 127) for _ in range(NUM_CONTEXTS)]
    # With --mts every CTU but each fourth sets mts_en. With --mip all every first candidate is a
    # MIP mode, and with --mip some each block draws one.
    ctu["mts"] = mts and index % 4 != 3
    ctu["mip"] = mip is not None
    ctu["modes"] = [MODE_DC] * 21
    for block in range(21):
        size = geometry(block)[2]
        if mip == "all" or (mip == "some" and rng.random() < 0.5):
            matrix = rng.randrange(pred_model.mip_matrices(size))
            ctu["modes"][block] = 128 + 64 * rng.randint(0, 1) + matrix
    return ctu


def record(ctu, result):
    words = [0] * RECORD_WORDS
    words[WORD_DEPTH] = ctu["depth_code"]
    words[WORD_QP] = ctu["qp"]
    words[WORD_BASE_QP] = ctu["base_qp"]
    words[WORD_FLAGS] = (int(ctu["above_available"]) | int(ctu["left_available"]) << 1 |
                         int(ctu["last_col"]) << 2)
    words[WORD_LUMA:WORD_LUMA + 256] = ctu["luma"]
    words[WORD_LEFT:WORD_LEFT + 16] = ctu["left"]
    words[WORD_ABOVE:WORD_ABOVE + 48] = ctu["above"]
    words[WORD_STATES:WORD_STATES + NUM_CONTEXTS] = ctu["states"]
    words[WORD_COMPLEXITY] = result["complexity"]
    words[WORD_CAND_COST:WORD_CAND_COST + 21] = result["cand_cost"]
    words[WORD_SPLIT16] = result["split16"]
    words[WORD_SPLIT8] = result["split8"]
    words[WORD_DISTORTION:WORD_DISTORTION + 21] = [d & 0xFFFFFFFF for d in result["distortion"]]
    words[WORD_DISTORTION_HIGH:WORD_DISTORTION_HIGH + 21] = [d >> 32 for d in result["distortion"]]
    words[WORD_RATE:WORD_RATE + 21] = result["rate"]
    words[WORD_DQ] = int(ctu["dq"])
    words[WORD_MTS] = int(ctu["mts"])
    words[WORD_MIP] = int(ctu["mip"])
    words[WORD_MODE:WORD_MODE + 21] = ctu["modes"]
    assert len(words) == RECORD_WORDS
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--ctus", type=int, default=6)
    parser.add_argument("--worst", action="store_true", help="12-bit white noise at QP 0")
    parser.add_argument("--dq", action="store_true", help="dependent quantization in every CTU")
    parser.add_argument("--mts", action="store_true", help="mts_en in three CTUs of four")
    parser.add_argument("--mip", choices=["all", "some"], help="MIP first candidates")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    header = [0] * RECORD_WORDS
    header[0] = args.ctus
    table = None
    if args.mip:
        header[HEADER_TABLE] = 1
        table = [rng.randrange(256) for _ in range(MIP_TABLE_BYTES)]
        with open(args.out + ".table", "w") as handle:
            for word in range(MIP_TABLE_BYTES // 4):
                value = sum(table[4 * word + i] << (8 * i) for i in range(4))
                handle.write(f"{value:08x}\n")
    lines = [f"{w:08x}" for w in header]
    for index in range(args.ctus):
        ctu = make_ctu(rng, index, args.ctus, args.worst, args.dq, args.mts, args.mip)
        lines += [f"{w:08x}" for w in record(ctu, encode_ctu(ctu, table))]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
