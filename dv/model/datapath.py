import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

TAPS = 16
FFE_SHIFT = 7
Y_MIN = -256
Y_MAX = 255
BM_SHIFT = 10   # metric of e4, in 1/4 y units
LEVEL_DROP = 5  # level accumulator bits below L4
BM_MAX = 63
STATES = 4


def rounded_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def alpha_terms(alpha, levels):
    # AL_i = round(alpha * L_i / 2^6), per block
    return rounded_shift(alpha[:, None] * levels, 6)


# FFE

def ffe(samples, taps, cursor, nsym):
    """y-blocks for the blocks of taps (one row of 16 taps per block).

    samples[0] is the sample 15 symbols before the first block, and samples
    reach cursor symbols past the last block."""
    blocks = len(taps)
    windows = sliding_window_view(samples, TAPS)
    start = np.arange(blocks * nsym) + cursor
    rows = windows[start].reshape(blocks, nsym, TAPS)
    acc = np.einsum("bij,bj->bi", rows.astype(np.int64), taps[:, ::-1].astype(np.int64))
    y = rounded_shift(acc, FFE_SHIFT)
    saturated = (y < Y_MIN) | (y > Y_MAX)
    return np.clip(y, Y_MIN, Y_MAX), saturated


# SLICER

def _compose_table():
    # COMPOSE[f, g] is the packed map p -> f(g(p))
    maps = (np.arange(256)[:, None] >> (2 * np.arange(STATES))[None, :]) & 3
    composed = maps[np.arange(256)[:, None, None], maps[None, :, :]]
    return (composed << (2 * np.arange(STATES))).sum(axis=2).astype(np.int64)


COMPOSE = _compose_table()


def slicer(y, thresholds, alpha_level, carry_decision):
    """Decisions d and u for consecutive y-blocks, starting from the carry."""
    blocks, nsym = y.shape

    # map from the previous decision p to the current one, per symbol, packed
    # two bits per p so that composing two maps is one table lookup
    bounds = thresholds[:, None, None, :] + alpha_level[:, None, :, None]
    maps = np.sum(y[:, :, None, None] >= bounds, axis=3).reshape(blocks * nsym, STATES)
    prefix = (maps << (2 * np.arange(STATES))).sum(axis=1)

    # parallel prefix of the 4-to-4 maps
    step = 1
    count = len(prefix)
    while step < count:
        prefix[step:] = COMPOSE[prefix[step:], prefix[:-step]]
        step *= 2
    decisions = ((prefix >> (2 * carry_decision)) & 3).reshape(blocks, nsym)

    previous = np.concatenate([[carry_decision], decisions.reshape(-1)[:-1]]).reshape(blocks, nsym)
    u = y - np.take_along_axis(alpha_level, previous, axis=1)
    return decisions, u


def phase_detector(decisions, u, carry_decision, carry_u):
    """Mueller-Muller sum and transition count per block."""
    flat_d = decisions.reshape(-1)
    flat_u = u.reshape(-1)
    level = 2 * flat_d.astype(np.int64) - 3
    previous_level = np.concatenate([[2 * carry_decision - 3], level[:-1]])
    previous_u = np.concatenate([[carry_u], flat_u[:-1]])
    previous_d = np.concatenate([[carry_decision], flat_d[:-1]])
    term = flat_u * previous_level - previous_u * level
    blocks = decisions.shape[0]
    z_pd = term.reshape(blocks, -1).sum(axis=1)
    trans = (flat_d != previous_d).reshape(blocks, -1).sum(axis=1)
    return z_pd, trans


# MLSE

def level_quarters(level_acc):
    # L4_i, the level and two accumulator bits below it
    return level_acc >> LEVEL_DROP


def alpha_quarters(alpha, level4):
    # AL4_p = (alpha L4_p + 32) >>> 6, per block
    return rounded_shift(alpha[:, None] * level4, 6)


def expected(level4, alpha4):
    # E4(p, c) = L4_c + AL4_p, per block [block, p, c]
    return level4[:, None, :] + alpha4[:, :, None]


def branch_metrics(y, level4, alpha4):
    """Limited metrics [block, symbol, p, c] and the per-symbol saturation flag."""
    level = expected(level4, alpha4)
    raw = (4 * y[:, :, None, None] - level[:, None, :, :]) ** 2 >> BM_SHIFT
    saturated = np.all(raw > BM_MAX, axis=(2, 3))
    return np.minimum(raw, BM_MAX).astype(np.int16), saturated


def mlse_windows(metrics, starts, lead, segment, steps):
    """Decisions of windows whose first step is symbol starts[w] of metrics.

    metrics is [symbol, p, c]. Returns [window, segment] decisions and the
    largest path-metric spread after any step.

    The path-metric spread never exceeds 63, so every four candidates lie
    within 126 and the modulo-256 order equals the order of the unwrapped
    metrics. The ACS therefore runs on plain integers. Each candidate is packed
    as metric, predecessor and survivor in one integer, so one minimum picks
    the lowest metric, then the lowest predecessor, and carries the survivor.
    Metrics are renormalized every 8 steps, so the packed value fits 31 bits."""
    windows = len(starts)
    index = starts[None, :] + np.arange(steps)[:, None]
    packed = np.empty((steps, STATES, STATES, windows), dtype=np.int32)     # [step, p, c, w]
    packed[:] = np.moveaxis(metrics[index], 1, 3)
    packed <<= 20
    packed += (np.arange(STATES, dtype=np.int32) << 16)[None, :, None, None]
    key = np.zeros((STATES, windows), dtype=np.int32)                         # path << 20 | survivor
    state = np.arange(STATES, dtype=np.int32)[:, None]
    spread = 0
    for step in range(steps):
        candidate = key[:, None, :] + packed[step]
        key = np.minimum(np.minimum(candidate[0], candidate[1]), np.minimum(candidate[2], candidate[3]))
        key &= ~0xF0000
        if lead <= step < lead + segment:
            key |= state << (2 * (step - lead))
        if step % 8 == 7:
            path = key >> 20
            spread = max(spread, int((path.max(axis=0) - path.min(axis=0)).max()))
            key -= path.min(axis=0)[None, :] << 20

    path = key >> 20
    spread = max(spread, int((path.max(axis=0) - path.min(axis=0)).max()))
    final = np.argmin(path, axis=0)
    chosen = key[final, np.arange(windows)] & 0xFFFF
    decisions = (chosen[:, None] >> (2 * np.arange(segment))[None, :]) & 3
    return decisions, spread


GRAY = np.array([[0, 0], [0, 1], [1, 1], [1, 0]], dtype=np.int64)   # index 0..3, MSB first


def gray_bits(decisions):
    decisions = np.asarray(decisions, dtype=np.int64)
    return GRAY[decisions].reshape(decisions.shape[:-1] + (-1,))
