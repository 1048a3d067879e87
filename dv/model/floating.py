import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])
SYMBOL_POWER = 5.0
ALPHA_MAX = 0.75
TAPS = 16
STEPS_PER_UI = 128
ROW_CHUNK = 1 << 16


class Equalizer:
    def __init__(self, taps, alpha, delay, mse, power):
        self.taps = taps
        self.alpha = alpha
        self.delay = delay
        self.mse = mse
        self.power = power
        self.snr_db = 10.0 * np.log10(power / mse) if mse > 0 else np.inf

    def __repr__(self):
        return "Equalizer(snr_db=%.3f, alpha=%.4f, delay=%d)" % (self.snr_db, self.alpha, self.delay)


def read_pulse(path):
    values = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith(("#", "//", "%")):
                continue
            try:
                values.append(float(text))
            except ValueError:
                raise ValueError("%s:%d: not a number: %r" % (path, number, text))
    if not values:
        raise ValueError("%s: no samples" % path)
    return np.array(values)


# FFE IN THE ADC FRAME
# y(n) = sum_j w_j x(n + m - j), so y(n) lines up with x(n) and the target is
# U (a(n - delay) + alpha a(n - delay - 1)).

def equalize(samples, taps, cursor):
    samples = np.asarray(samples, dtype=float)
    taps = np.asarray(taps, dtype=float)
    full = np.convolve(samples, taps)
    out = np.full(len(samples), np.nan)
    count = len(taps)

    # full[i] = sum_j w_j x(i - j), so y(n) = full[n + m], valid once n + m >= taps - 1
    first = max(0, count - 1 - cursor)
    last = len(samples) - cursor
    out[first:last] = full[first + cursor:last + cursor]
    return out


def _valid_rows(sample_count, symbol_count, cursor, delays, taps):
    first = max(taps - 1 - cursor, max(delays) + 1)
    last = min(sample_count - cursor, symbol_count + min(delays))
    if last - first < 4 * taps:
        raise ValueError("too few aligned samples for a %d-tap fit" % taps)
    return first, last


def _correlations(samples, symbols, cursor, delays, taps):
    samples = np.asarray(samples, dtype=float)
    symbols = np.asarray(symbols, dtype=float)
    first, last = _valid_rows(len(samples), len(symbols), cursor, delays, taps)
    windows = sliding_window_view(samples, taps)
    span = max(delays) - min(delays) + 2
    autocorr = np.zeros((taps, taps))
    cross = np.zeros((span, taps))
    symbol_corr = np.zeros((span, span))

    # rows in chunks so the regression matrix is never built whole
    for start in range(first, last, ROW_CHUNK):
        stop = min(last, start + ROW_CHUNK)
        rows = windows[start + cursor - taps + 1:stop + cursor - taps + 1, ::-1]
        lagged = np.stack([symbols[start - d:stop - d] for d in range(min(delays), max(delays) + 2)])
        autocorr += rows.T @ rows
        cross += lagged @ rows
        symbol_corr += lagged @ lagged.T
    return autocorr, cross, symbol_corr, last - first


def _solve(autocorr, cross_main, cross_prev, main_main, main_prev, prev_prev, alpha):
    inverse_main = np.linalg.solve(autocorr, cross_main)
    inverse_prev = np.linalg.solve(autocorr, cross_prev)

    # MSE / U^2 = a0 + 2 alpha a1 + alpha^2 a2
    a0 = main_main - cross_main @ inverse_main
    a1 = main_prev - cross_main @ inverse_prev
    a2 = prev_prev - cross_prev @ inverse_prev
    if alpha is None:
        alpha = float(np.clip(-a1 / a2, 0.0, ALPHA_MAX)) if a2 > 0 else 0.0
    taps = inverse_main + alpha * inverse_prev
    mse = a0 + 2 * alpha * a1 + alpha * alpha * a2
    power = main_main + 2 * alpha * main_prev + alpha * alpha * prev_prev
    return taps, alpha, max(mse, 0.0), power


def find_delay(samples, symbols, search=64):
    samples = np.asarray(samples, dtype=float) - np.mean(samples)
    symbols = np.asarray(symbols, dtype=float)
    count = min(len(samples), len(symbols)) - search
    if count < 64:
        raise ValueError("too few samples to align")
    scores = np.abs(np.correlate(samples[:count + search - 1], symbols[:count], mode="valid"))
    return int(np.argmax(scores))


def mmse_from_samples(samples, symbols, cursor, unit=1.0, alpha=None, taps=TAPS, delay=None, search=0):
    # Least-squares taps over the logged block, alpha optimum in [0, 0.75] unless
    # given. The delay defaults to the main cursor found by correlation, so tap m
    # weighs the main cursor as in the lane. search > 0 also tries delays around it.
    centre = find_delay(samples, symbols) if delay is None else delay
    delays = [d for d in range(centre - search, centre + search + 1) if d >= 0]
    autocorr, cross, symbol_corr, rows = _correlations(samples, symbols, cursor, delays, taps)
    best = None
    for d in delays:
        row = d - min(delays)
        taps_unit, alpha_d, mse, power = _solve(
            autocorr, cross[row], cross[row + 1],
            symbol_corr[row, row], symbol_corr[row, row + 1], symbol_corr[row + 1, row + 1], alpha)
        result = Equalizer(unit * taps_unit, alpha_d, d, unit * unit * mse / rows, unit * unit * power / rows)
        if best is None or result.snr_db > best.snr_db:
            best = result
    return best


def evaluate_taps(samples, symbols, taps, cursor, unit, alpha, delay):
    # SNR of given taps against the given target, over the rows every tap reaches
    y = equalize(samples, taps, cursor)
    symbols = np.asarray(symbols, dtype=float)
    first, last = _valid_rows(len(samples), len(symbols), cursor, [delay], len(taps))
    target = unit * (symbols[first - delay:last - delay] + alpha * symbols[first - delay - 1:last - delay - 1])
    error = y[first:last] - target
    return Equalizer(np.asarray(taps, dtype=float), alpha, delay, np.mean(error ** 2), np.mean(target ** 2))


# ANALYTIC MMSE
# x(n) = sum_i h_i a(n - i) + noise, with h_i = p[128 i + phase + offset],
# so a larger phase samples later on the pulse.

def cursors(pulse, phase, offset=0, steps=STEPS_PER_UI):
    pulse = np.asarray(pulse, dtype=float)
    start = phase + offset
    if start < 0:
        raise ValueError("phase plus offset before the first pulse point")
    return pulse[start::steps]


def mmse_from_pulse(pulse, phase, noise_var, cursor, unit=1.0, alpha=None, taps=TAPS,
                    delay=None, search=0, offset=0, steps=STEPS_PER_UI):
    # The delay defaults to the largest cursor at this phase, as for samples.
    h = cursors(pulse, phase, offset, steps)
    length = len(h)

    # column s of shape holds the weight of a(n + s) in x(n + m - j)
    shifts = np.arange(cursor - (taps - 1) - (length - 1), cursor + 1)
    index = cursor - np.arange(taps)[:, None] - shifts[None, :]
    inside = (index >= 0) & (index < length)
    shape = np.where(inside, h[np.clip(index, 0, length - 1)], 0.0)
    autocorr = shape @ shape.T + (noise_var / SYMBOL_POWER) * np.eye(taps)

    centre = int(np.argmax(np.abs(h))) if delay is None else delay
    best = None
    for d in range(centre - search, centre + search + 1):
        main = -d - shifts[0]
        if main < 1 or main >= len(shifts):
            continue
        taps_unit, alpha_d, mse, power = _solve(autocorr, shape[:, main], shape[:, main - 1], 1.0, 0.0, 1.0, alpha)
        result = Equalizer(unit * taps_unit, alpha_d, d, unit * unit * SYMBOL_POWER * mse,
                           unit * unit * SYMBOL_POWER * power)
        if best is None or result.snr_db > best.snr_db:
            best = result
    if best is None:
        raise ValueError("delay %r outside the pulse" % delay)
    return best


def phase_sweep(pulse, noise_var, cursor, alpha=None, taps=TAPS, search=0, offset=0, steps=STEPS_PER_UI):
    snr = np.array([mmse_from_pulse(pulse, phase, noise_var, cursor, 1.0, alpha, taps, None, search,
                                    offset, steps).snr_db
                    for phase in range(steps)])
    return snr, int(np.argmax(snr))


def phase_error_ui(phase_codes, optimum, steps=STEPS_PER_UI):
    # signed distance modulo one UI, in UI
    delta = (np.asarray(phase_codes, dtype=float) - optimum + steps / 2) % steps - steps / 2
    return delta / steps


# UNWINDOWED VITERBI
# State is the previous symbol, branch p -> c expects L_c + alpha L_p. Every state
# starts at 0, ties go to the lowest predecessor and the last decision comes from
# the lowest-index minimum state.

def expected_levels(levels, alpha):
    levels = np.asarray(levels, dtype=float)
    return levels[None, :] + alpha * levels[:, None]


def viterbi_reference(y, levels, alpha):
    expected = expected_levels(levels, alpha)
    metric = np.zeros(4)
    pointers = np.zeros((len(y), 4), dtype=np.int8)
    for n, value in enumerate(y):
        candidate = metric[:, None] + (value - expected) ** 2
        pointers[n] = np.argmin(candidate, axis=0)
        metric = candidate[pointers[n], np.arange(4)]
    state = int(np.argmin(metric))
    decisions = np.zeros(len(y), dtype=np.int8)
    for n in range(len(y) - 1, -1, -1):
        decisions[n] = state
        state = pointers[n, state]
    return decisions


def viterbi(y, levels, alpha, chunk=None):
    # Chunked form of viterbi_reference. The transfer matrix of every chunk is
    # built in parallel, the chunk start metrics follow from those in sequence,
    # and the forward pass and traceback then run across all chunks at once.
    y = np.asarray(y, dtype=float)
    count = len(y)
    if count == 0:
        return np.zeros(0, dtype=np.int8)
    if chunk is None:
        chunk = max(64, int(np.sqrt(count)))
    chunks = -(-count // chunk)
    padded = np.zeros(chunks * chunk)
    padded[:count] = y
    real = np.zeros(chunks * chunk, dtype=bool)
    real[:count] = True
    grid_y = np.ascontiguousarray(padded.reshape(chunks, chunk).T)
    grid_real = np.ascontiguousarray(real.reshape(chunks, chunk).T)
    expected = expected_levels(levels, alpha)[:, :, None]

    # Padding steps carry zero metrics, so their traceback picks the lowest-index
    # minimum of the last real step, as the plain form does.
    def branch(t):
        return np.where(grid_real[t], (grid_y[t] - expected) ** 2, 0.0)

    # chunk transfer matrices (min-plus), indexed [start, end, chunk]
    transfer = branch(0)
    for t in range(1, chunk):
        metric = branch(t)
        best = transfer[:, 0, None, :] + metric[None, 0]
        for p in range(1, 4):
            np.minimum(best, transfer[:, p, None, :] + metric[None, p], out=best)
        transfer = best - best.min(axis=(0, 1))

    # start metrics in sequence
    starts = np.zeros((4, chunks))
    metric = np.zeros(4)
    for i in range(chunks):
        starts[:, i] = metric
        metric = np.min(metric[:, None] + transfer[:, :, i], axis=0)
        metric -= metric.min()

    # forward pass with pointers, lowest predecessor on a tie
    pointers = np.zeros((chunk, 4, chunks), dtype=np.int8)
    metric = starts
    for t in range(chunk):
        branch_metric = branch(t)
        best = metric[0, None, :] + branch_metric[0]
        choice = np.zeros((4, chunks), dtype=np.int8)
        for p in range(1, 4):
            candidate = metric[p, None, :] + branch_metric[p]
            better = candidate < best
            best = np.where(better, candidate, best)
            choice[better] = p
        pointers[t] = choice
        metric = best - best.min(axis=0)
    final = int(np.argmin(metric[:, -1]))

    # chunk maps from end state to the state before the chunk
    every = np.arange(chunks)
    mapping = np.tile(np.arange(4)[:, None], (1, chunks))
    for t in range(chunk - 1, -1, -1):
        mapping = pointers[t][mapping, every[None, :]]
    ends = np.zeros(chunks, dtype=np.int64)
    ends[-1] = final
    for i in range(chunks - 1, 0, -1):
        ends[i - 1] = mapping[ends[i], i]

    # traceback inside every chunk
    decisions = np.zeros((chunk, chunks), dtype=np.int8)
    state = ends
    for t in range(chunk - 1, -1, -1):
        decisions[t] = state
        state = pointers[t][state, every]
    return decisions.T.reshape(-1)[:count]


def symbol_error_ratio(decided, sent, skip=0):
    decided = np.asarray(decided)
    sent = np.asarray(sent)
    if decided.shape != sent.shape:
        raise ValueError("decisions and symbols differ in length")
    decided = decided[skip:len(decided) - skip]
    sent = sent[skip:len(sent) - skip]
    errors = int(np.count_nonzero(decided != sent))
    return errors / max(1, len(sent)), errors, len(sent)
