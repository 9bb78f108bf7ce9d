"""Integer transform and quantizer reference, written from the Decoding process."""

import functools

import numpy as np

DCT2, DST7, DCT8 = 0, 1, 2
KERNEL_NAMES = {DCT2: "DCT-II", DST7: "DST-VII", DCT8: "DCT-VIII"}

# MTS pair index to (horizontal, vertical) kernel
MTS_PAIRS = [(DCT2, DCT2), (DST7, DST7), (DCT8, DST7), (DST7, DCT8), (DCT8, DCT8)]

# integer magnitudes of the Decoding process, section Transform kernels
DCT2_MAGNITUDES = {4: [64, 83, 36], 8: [64, 89, 83, 75, 50, 36, 18],
                   16: [64, 90, 89, 87, 83, 80, 75, 70, 57, 50, 43, 36, 25, 18, 9]}
SINE_MAGNITUDES = {4: [29, 55, 74, 84], 8: [17, 32, 46, 60, 71, 78, 85, 86],
                   16: [8, 17, 25, 33, 40, 48, 55, 62, 68, 73, 77, 81, 85, 87, 88, 88]}

COEF_MIN, COEF_MAX = -32768, 32767
RESID_MIN, RESID_MAX = -4096, 4095


def real_kernel(kind, size):
    """Orthonormal real basis, row k is basis function k."""
    k = np.arange(size)[:, None]
    n = np.arange(size)[None, :]
    if kind == DCT2:
        scale = np.where(k == 0, np.sqrt(1.0 / size), np.sqrt(2.0 / size))
        return scale * np.cos(np.pi * (2 * n + 1) * k / (2 * size))
    if kind == DST7:
        return np.sqrt(4.0 / (2 * size + 1)) * np.sin(np.pi * (2 * k + 1) * (n + 1) / (2 * size + 1))
    return np.sqrt(4.0 / (2 * size + 1)) * np.cos(np.pi * (2 * k + 1) * (2 * n + 1) / (4 * size + 2))


def _magnitude_map(kind, size):
    """Pairs of (real magnitude, integer) that the integer kernel takes its entries from."""
    scale = 64.0 * np.sqrt(size)
    if kind == DCT2:
        pairs = [(64.0, 64)]
        odd = DCT2_MAGNITUDES[16][1:8] + [64] + DCT2_MAGNITUDES[16][8:]
        for m in range(1, 16):
            pairs.append((64.0 * np.sqrt(2.0) * np.cos(np.pi * m / 32), odd[m - 1]))
        return pairs
    return [(scale * np.sqrt(4.0 / (2 * size + 1)) * np.sin(np.pi * m / (2 * size + 1)),
             SINE_MAGNITUDES[size][m - 1]) for m in range(1, size + 1)]


@functools.lru_cache(maxsize=None)
def int_kernel(kind, size):
    """Integer kernel: every entry of the scaled real kernel replaced by its tabled magnitude."""
    real = 64.0 * np.sqrt(size) * real_kernel(kind, size)
    pairs = _magnitude_map(kind, size)
    reals = np.array([p[0] for p in pairs])
    out = np.zeros((size, size), dtype=np.int64)
    for k in range(size):
        for n in range(size):
            value = real[k, n]
            if abs(value) < 1e-6:
                continue
            index = int(np.argmin(np.abs(reals - abs(value))))
            out[k, n] = int(np.sign(value)) * pairs[index][1]
    out.setflags(write=False)
    return out


def _round_shift(values, shift):
    return (values + (1 << (shift - 1))) >> shift


def fwd2d(residual, hor, ver, depth):
    """Forward transform of an N x N residual block, rows first."""
    size = residual.shape[0]
    log2 = size.bit_length() - 1
    first = log2 + depth - 9
    second = log2 + 6
    mh = int_kernel(hor, size)
    mv = int_kernel(ver, size)
    rows = np.clip(_round_shift(residual.astype(np.int64) @ mh.T, first), COEF_MIN, COEF_MAX)
    return np.clip(_round_shift(mv @ rows, second), COEF_MIN, COEF_MAX)


def inv2d_exact(coef, hor, ver, depth):
    """Inverse transform as the Decoding process states it, columns first, before narrowing."""
    size = coef.shape[0]
    mh = int_kernel(hor, size)
    mv = int_kernel(ver, size)
    cols = np.clip(_round_shift(mv.T @ coef.astype(np.int64), 7), COEF_MIN, COEF_MAX)
    return _round_shift(cols @ mh, 20 - depth)


def inv2d(coef, hor, ver, depth):
    """Inverse transform narrowed to the residual width, as the reconstruction uses it."""
    return np.clip(inv2d_exact(coef, hor, ver, depth), RESID_MIN, RESID_MAX)


def forward_gain(size, depth):
    """Scale of the integer forward transform over the orthonormal one."""
    return 2.0 ** (15 - depth - (size.bit_length() - 1))


# QUANTIZATION

QUANT_SCALE = [26214, 23302, 20560, 18396, 16384, 14564]
DEQUANT_SCALE = [40, 45, 51, 57, 64, 72]
LEVEL_MAX = 32767
DQ_NEXT_STATE = [[0, 2], [2, 0], [1, 3], [3, 1]]


def qp_max(depth):
    return 51 + 6 * (depth - 8)


def quant(coef, qp, size, depth):
    """Scalar quantization with a rounding offset of 171/512 of a step."""
    log2 = size.bit_length() - 1
    qbits = 14 + qp // 6 + 15 - depth - log2
    magnitude = (np.abs(coef.astype(np.int64)) * QUANT_SCALE[qp % 6] + (171 << (qbits - 9))) >> qbits
    return np.sign(coef) * np.minimum(magnitude, LEVEL_MAX)


def dequant(level, qp, size, depth, q1=None):
    """Scalar dequantization, or dependent dequantization when q1 flags are given."""
    log2 = size.bit_length() - 1
    level = level.astype(np.int64)
    shift = depth + log2 - 9
    if q1 is None:
        value = level * DEQUANT_SCALE[qp % 6] << (qp // 6)
    else:
        qp = qp + 1
        shift += 1
        value = (2 * level - np.where(q1, np.sign(level), 0)) * DEQUANT_SCALE[qp % 6] << (qp // 6)
    return np.clip((value + (1 << (shift - 1))) >> shift, COEF_MIN, COEF_MAX)


def dq_states(levels_in_scan_order):
    """Quantizer state before every level, starting from state 0."""
    state = 0
    states = []
    for level in levels_in_scan_order:
        states.append(state)
        state = DQ_NEXT_STATE[state][int(level) & 1]
    return states
