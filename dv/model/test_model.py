import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import datapath, floating, lane, prbs  # noqa: E402
from model import registers as reg  # noqa: E402

CHECKS = []


def check(function):
    CHECKS.append(function)
    return function


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


# PRBS AND GRAY

@check
def prbs31_from_all_ones():
    # all-ones seed: b(31..58) = 1 ^ 1 = 0, then b(59) = b(28) ^ b(31) = 1
    bits = prbs.prbs31(64)
    expect(np.all(bits[:31] == 1), "seed bits")
    expect(np.all(bits[31:59] == 0), "bits 31..58 must be 0")
    expect(bits[59] == 1, "bit 59 must be 1")


@check
def prbs31_forms_agree():
    seed = 0x1234567
    bits = prbs.prbs31(20000, seed)
    serial, _ = prbs.prbs31_step(seed, 20000 - 31)
    expect(np.array_equal(bits[31:], serial), "vector and serial generators differ")
    n = np.arange(31, 20000)
    expect(np.array_equal(bits[n], bits[n - 31] ^ bits[n - 28]), "recurrence b(n) = b(n-31) ^ b(n-28)")


@check
def gray_mapping():
    bits = prbs.levels_to_bits([-3, -1, 1, 3])
    expect(list(bits) == [0, 0, 0, 1, 1, 1, 1, 0], "Gray pairs 00 01 11 10, MSB first")
    levels = prbs.bits_to_levels([1, 0, 0, 1, 1, 1, 0, 0])
    expect(list(levels) == [3, -1, 1, -3], "Gray decode")


# ANALYTIC MMSE

def single_cursor_pulse(phase=40, extra=()):
    pulse = np.zeros(32 * floating.STEPS_PER_UI)
    pulse[8 * floating.STEPS_PER_UI + phase] = 1.0
    for ui, value in extra:
        pulse[(8 + ui) * floating.STEPS_PER_UI + phase] = value
    return pulse


@check
def mmse_single_cursor():
    # h = [1], alpha = 0: SNR = 1 + 5 / 0.05 = 101, the main tap U / (1 + 0.01)
    result = floating.mmse_from_pulse(single_cursor_pulse(), 40, 0.05, cursor=3, unit=32, alpha=0.0)
    expect(abs(result.snr_db - 10 * np.log10(101)) < 1e-9, "SNR %r" % result.snr_db)
    expect(abs(result.taps[3] - 32 / 1.01) < 1e-9, "main tap %r" % result.taps[3])
    expect(np.allclose(np.delete(result.taps, 3), 0), "other taps must be 0")


@check
def mmse_alpha_follows_first_postcursor():
    # h = [1, 0.5]: the 1 + 0.5D target needs only the main tap, so alpha -> 0.5
    pulse = single_cursor_pulse(extra=[(1, 0.5)])
    result = floating.mmse_from_pulse(pulse, 40, 1e-6, cursor=3, unit=32)
    expect(abs(result.alpha - 0.5) < 1e-3, "alpha %r" % result.alpha)
    expect(abs(result.taps[3] - 32) < 0.01, "main tap %r" % result.taps[3])
    expect(result.snr_db > 60, "SNR %r" % result.snr_db)


@check
def mmse_alpha_clipped():
    pulse = single_cursor_pulse(extra=[(1, 0.9)])
    result = floating.mmse_from_pulse(pulse, 40, 0.01, cursor=3, unit=32)
    expect(result.alpha == floating.ALPHA_MAX, "alpha %r must clip to 0.75" % result.alpha)


@check
def phase_sweep_finds_peak():
    time = (np.arange(40 * floating.STEPS_PER_UI) - (8 * floating.STEPS_PER_UI + 40)) / floating.STEPS_PER_UI
    pulse = np.exp(-(time / 0.7) ** 2)
    snr, best = floating.phase_sweep(pulse, 0.01, cursor=3, alpha=0.0)
    expect(best == 40, "best phase %d" % best)
    expect(len(snr) == 128, "one SNR per phase")


@check
def samples_match_analytic():
    rng = np.random.default_rng(5)
    time = np.arange(40 * floating.STEPS_PER_UI) / floating.STEPS_PER_UI
    pulse = np.exp(-((time - 8.3) / 0.9) ** 2) + 0.3 * np.exp(-((time - 9.3) / 1.2) ** 2)
    pulse /= pulse.max()
    symbols = prbs.prbs31_symbols(100000, 0x5A5A5A5)
    h = floating.cursors(pulse, 40)
    samples = np.convolve(symbols, h)[:len(symbols)] + rng.normal(0, 0.1, len(symbols))
    analytic = floating.mmse_from_pulse(pulse, 40, 0.01, cursor=4, unit=32)
    fitted = floating.mmse_from_samples(samples, symbols, cursor=4, unit=32)
    expect(fitted.delay == analytic.delay, "delay %d vs %d" % (fitted.delay, analytic.delay))
    expect(abs(fitted.snr_db - analytic.snr_db) < 0.2, "SNR %.3f vs %.3f" % (fitted.snr_db, analytic.snr_db))
    expect(abs(fitted.alpha - analytic.alpha) < 0.02, "alpha %.4f vs %.4f" % (fitted.alpha, analytic.alpha))
    again = floating.evaluate_taps(samples, symbols, fitted.taps, 4, 32, fitted.alpha, fitted.delay)
    expect(abs(again.snr_db - fitted.snr_db) < 0.05, "evaluated SNR %.3f" % again.snr_db)


# VITERBI

@check
def viterbi_hand_cases():
    levels = floating.LEVELS
    expect(list(floating.viterbi([3.0, 3.0], levels, 0.0)) == [3, 3], "clean +3 +3")

    # y = 0 is equidistant from -1 and +1, and the tie goes to the lower index
    expect(list(floating.viterbi([0.0], levels, 0.0)) == [1], "tie to -1")

    # alpha = 0.5: +3 then -1 gives 3 + 1.5 = 4.5 and -1 + 1.5 = 0.5
    sent = [3, 1, 0, 2]
    y = [levels[c] + 0.5 * levels[p] for p, c in zip([0] + sent[:-1], sent)]
    y[0] = 3.0
    expect(list(floating.viterbi(y, levels, 0.5)) == sent, "1 + 0.5D sequence")


@check
def viterbi_chunked_equals_plain():
    rng = np.random.default_rng(7)
    levels = floating.LEVELS
    sent = rng.integers(0, 4, 3000)
    for alpha in (0.0, 0.4, 0.75):
        clean = levels[sent] + alpha * levels[np.concatenate([[0], sent[:-1]])]
        y = clean + rng.normal(0, 0.45, len(sent))
        plain = floating.viterbi_reference(y, levels, alpha)
        for chunk in (1, 7, 64, 1000, 5000):
            fast = floating.viterbi(y, levels, alpha, chunk=chunk)
            expect(np.array_equal(plain, fast), "alpha %.2f chunk %d differs" % (alpha, chunk))

    # integer samples on integer levels make ties common
    y = rng.integers(-5, 6, 2000).astype(float)
    plain = floating.viterbi_reference(y, levels, 0.5)
    for chunk in (3, 64, 333):
        expect(np.array_equal(plain, floating.viterbi(y, levels, 0.5, chunk=chunk)), "ties, chunk %d" % chunk)


@check
def symbol_error_ratio_counts():
    ratio, errors, count = floating.symbol_error_ratio([0, 1, 2, 3, 0], [0, 1, 2, 2, 0])
    expect((errors, count) == (1, 5) and ratio == 0.2, "SER")


# BIT-TRUE KERNELS AGAINST PLAIN LOOPS

def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


@check
def ffe_rounding_and_saturation():
    # unity tap 128 at position m passes x(k) through unchanged
    rng = np.random.default_rng(10)
    samples = rng.integers(-64, 64, 15 + 16 + 3)
    taps = np.zeros((1, 16), dtype=np.int64)
    taps[0, 3] = 128
    y, saturated = datapath.ffe(samples, taps, 3, 16)
    expect(list(y[0]) == list(samples[15:31]) and not saturated.any(), "unity main tap")

    # halves round up: 64 -> 1, -64 -> 0, -65 -> -1, 127 -> 1, -129 -> -1
    sums = np.array([64, -64, -65, 127, -129, 32704, -32960])
    rounded = np.clip(datapath.rounded_shift(sums, 7), -256, 255)
    expect(list(rounded) == [1, 0, -1, 1, -1, 255, -256], "rounding %s" % list(rounded))

    # 16 x 511 x 63 saturates high, and the flag is raised
    y, saturated = datapath.ffe(np.full(15 + 4 + 5, 63), np.full((1, 16), 511), 5, 4)
    expect(list(y[0]) == [255] * 4 and saturated.all(), "saturation")


@check
def ffe_random_against_loop():
    rng = np.random.default_rng(11)
    nsym = 16
    for cursor in (2, 3, 4, 5):
        taps = rng.integers(-512, 512, (3, 16))
        samples = rng.integers(-64, 64, 15 + 3 * nsym + cursor)
        y, _ = datapath.ffe(samples, taps, cursor, nsym)
        for b in range(3):
            for i in range(nsym):
                k = 15 + b * nsym + i
                acc = sum(int(taps[b, j]) * int(samples[k + cursor - j]) for j in range(16))
                value = max(-256, min(255, round_shift(acc, 7)))
                expect(y[b, i] == value, "m %d block %d symbol %d: %d vs %d" % (cursor, b, i, y[b, i], value))


def slicer_loop(y, thresholds, alpha, levels, carry_d, carry_u):
    decisions, us = [], []
    previous, previous_u = carry_d, carry_u
    z_pd, trans = 0, 0
    alpha_level = [round_shift(alpha * level, 6) for level in levels]
    for value in y:
        d = sum(int(value >= t + alpha_level[previous]) for t in thresholds)
        u = value - alpha_level[previous]
        z_pd += u * (2 * previous - 3) - previous_u * (2 * d - 3)
        trans += d != previous
        decisions.append(d)
        us.append(u)
        previous, previous_u = d, u
    return decisions, us, z_pd, trans


@check
def slicer_and_detector_against_loop():
    rng = np.random.default_rng(12)
    nsym = 32
    for alpha in (0, 17, 48):
        levels = np.array([-100, -30, 35, 96])
        thresholds = np.array([-70, 3, 60])
        y = rng.integers(-256, 256, (4, nsym))
        banks_t = np.tile(thresholds, (4, 1))
        al = datapath.alpha_terms(np.full(4, alpha), np.tile(levels, (4, 1)))
        decisions, u = datapath.slicer(y, banks_t, al, 2)
        z_pd, trans = datapath.phase_detector(decisions, u, 2, -40)
        carry_d, carry_u = 2, -40
        for b in range(4):
            d_loop, u_loop, z_loop, t_loop = slicer_loop(y[b], thresholds, alpha, levels, carry_d, carry_u)
            expect(list(decisions[b]) == d_loop, "alpha %d block %d decisions" % (alpha, b))
            expect(list(u[b]) == u_loop, "alpha %d block %d u" % (alpha, b))
            expect(z_pd[b] == z_loop and trans[b] == t_loop, "alpha %d block %d PD %d/%d vs %d/%d"
                   % (alpha, b, z_pd[b], trans[b], z_loop, t_loop))
            carry_d, carry_u = d_loop[-1], u_loop[-1]


@check
def alpha_term_rounding():
    # round(alpha L / 64): 48 * -96 / 64 = -72 exactly, 17 * 33 / 64 = 8.77 -> 9, 1 * -32 / 64 = -0.5 -> 0
    values = datapath.alpha_terms(np.array([48, 17, 1]), np.array([[-96] * 4, [33] * 4, [-32] * 4]))
    expect(list(values[:, 0]) == [-72, 9, 0], "AL %s" % list(values[:, 0]))


def window_loop(metrics, lead, segment, steps):
    # modulo-256 metrics and six pairwise comparisons, as written
    def less_equal(a, b):
        return ((b - a) % 256) < 128

    path = [0, 0, 0, 0]
    survivor = [[0] * segment for _ in range(4)]
    for step in range(steps):
        new_path, new_survivor = [], []
        for c in range(4):
            candidate = [(path[p] + int(metrics[step][p][c])) % 256 for p in range(4)]
            winners = [p for p in range(4) if all(less_equal(candidate[p], candidate[q]) for q in range(4))]
            best = min(winners)
            new_path.append(candidate[best])
            chosen = list(survivor[best])
            if lead <= step < lead + segment:
                chosen[step - lead] = c
            new_survivor.append(chosen if step >= lead else [0] * segment)
        path, survivor = new_path, new_survivor
    final = min(p for p in range(4) if all(less_equal(path[p], path[q]) for q in range(4)))
    return survivor[final]


@check
def mlse_window_against_loop():
    rng = np.random.default_rng(13)
    for segment, lead in ((8, 12), (4, 12)):
        steps = 2 * lead + segment
        windows = 60
        metrics = rng.integers(0, 64, (windows * steps, 4, 4))

        # some windows with all-equal or tied metrics
        metrics[:steps] = 5
        metrics[steps:2 * steps] = rng.integers(0, 2, (steps, 4, 4)) * 63
        starts = np.arange(windows) * steps
        decided, spread = datapath.mlse_windows(metrics, starts, lead, segment, steps)
        expect(spread <= 63, "path spread %d" % spread)
        for w in range(windows):
            expected = window_loop(metrics[w * steps:(w + 1) * steps], lead, segment, steps)
            expect(list(decided[w]) == expected, "segment %d window %d: %s vs %s"
                   % (segment, w, list(decided[w]), expected))


@check
def branch_metric_limit():
    # e4^2 >> 10 limited to 63: 252 -> 62, 255 -> 63, 256 -> 64 -> 63, so abs(e4) >= 256 everywhere saturates
    level4 = np.array([[1, 0, 0, 0]])
    metrics, saturated = datapath.branch_metrics(np.array([[64, 63, 200]]), level4, np.zeros((1, 4), dtype=np.int64))
    expect(list(metrics[0, :, 0, 1]) == [63, 62, 63], "metrics %s" % list(metrics[0, :, 0, 1]))
    expect(list(saturated[0]) == [False, False, True], "saturation %s" % list(saturated[0]))


@check
def expected_level_quarters():
    # L4 drops five accumulator bits, AL4 rounds halves up: 17 * -129 / 64 = -34.27 -> -34, 48 * 383 / 64 = 287.25 -> 287
    level_acc = np.array([[-129 << 5 | 31, 383 << 5, 0, 95 << 5 | 1]])
    level4 = datapath.level_quarters(level_acc)
    expect(list(level4[0]) == [-129, 383, 0, 95], "L4 %s" % list(level4[0]))
    values = datapath.alpha_quarters(np.array([17]), level4)
    expect(list(values[0]) == [-34, 102, 0, 25], "AL4 17 %s" % list(values[0]))
    values = datapath.alpha_quarters(np.array([48]), level4)
    expect(list(values[0]) == [-97, 287, 0, 71], "AL4 48 %s" % list(values[0]))
    # 1 * -32 / 64 = -0.5 rounds up to 0
    expect(int(datapath.alpha_quarters(np.array([1]), np.array([[-32]]))[0, 0]) == 0, "AL4 half")


@check
def alpha_slow_leaves_alpha():
    # bound of alpha lowered below its value: off the OFF = 0 block alpha is not written and counts no clip
    model = lane.Lane(16)
    model.sums = {}
    model._reset_csr()
    model._reset_datapath(False)
    bank = model.bank.copy()
    bank[reg.K_ALPHA] = 20 << 10
    model.high_limit = model.high_limit.copy()
    model.high_limit[reg.K_ALPHA] = 16 << 10
    control = lane.Control()
    control.enable = (True, True, True, False)
    control.moving = np.ones(reg.NCOEF, dtype=bool)
    control.shift = np.zeros(reg.NCOEF, dtype=np.int64)
    control.tap_vote = False
    control.alpha_slow = True
    step = np.zeros(reg.NCOEF, dtype=np.int64)
    step[reg.K_ALPHA] = -3
    step[0] = 2
    cases = ((False, 5, 20 << 10, 0), (False, 0, 16 << 10, 1), (True, 5, 20 << 10, 0), (True, 0, 16 << 10 | 512, 1))
    for vote, offset, alpha, clips in cases:
        control.alpha_vote = vote
        model.sums[(0, 0, 8, offset, 2, 24)] = (step, None, None, None, None, None, True)
        written, counted = model._update(bank, 0, control, 0, 8, offset, 2, 24)
        expect(written[reg.K_ALPHA] == alpha and counted == clips,
               "vote %d, OFF %d: alpha %d, clips %d" % (vote, offset, written[reg.K_ALPHA], counted))
        expect(written[0] == bank[0] + 2, "OFF %d: tap 0 %d" % (offset, written[0]))


@check
def gray_bus_order():
    bits = datapath.gray_bits(np.array([[0, 1, 2, 3]]))
    expect(list(bits[0]) == [0, 0, 0, 1, 1, 1, 1, 0], "bus bits %s" % list(bits[0]))


@check
def snr_log_table():
    # lg(1) = 0, lg(64) = 384, lg(96) = 384 + round(64 log2 1.5) = 421
    expect(lane.leading_log(1) == 0 and lane.leading_log(64) == 384, "lg of powers of two")
    expect(lane.leading_log(96) == 421, "lg(96) = %d" % lane.leading_log(96))
    expect(lane.leading_log(3) == 64 + 37, "lg(3): p = 1, f = 32 -> %d" % lane.leading_log(3))

    # S / N = 1024: lg difference 640, (193 * 640 + 128) >> 8 = 483 -> 30.19 dB
    expect(lane.snr_code(1024 * 77, 77) == 483, "30 dB code %d" % lane.snr_code(1024 * 77, 77))
    expect(lane.snr_code(5, 0) == 2047 and lane.snr_code(0, 5) == -2048, "zero sums")


@check
def loop_filter_cases():
    # P = 1000 >> 3 = 125, I = 512 adds 2, PHI 100 -> 227, dI = 1000 >> 10 = 0
    phi, integral, p, clamped, bounded = lane.loop_filter(100, 512, 1000, True, True, 3, 10)
    expect((phi, integral, p, clamped, bounded) == (227, 512, 125, False, False), "plain step")

    # a large z clamps the step at 8 codes and blocks integration towards the clamp
    phi, integral, p, clamped, bounded = lane.loop_filter(0, 0, 100000, True, True, 0, 4)
    expect((phi, integral, clamped) == (8192, 0, True), "clamp %r" % ((phi, integral, clamped),))

    # integral at its bound, and the wrap of PHI modulo 2^17
    phi, integral, p, clamped, bounded = lane.loop_filter((1 << 17) - 10, 1835000, 640, True, True, 10, 3)
    expect(integral == 1835008 and bounded, "integral bound %d" % integral)
    expect(phi == ((1 << 17) - 10 + (1835000 >> 8)) % (1 << 17), "wrap %d" % phi)

    # a closed block: P = 0, I holds, the phase keeps moving at I >> 8
    phi, integral, p, clamped, bounded = lane.loop_filter(0, -2560, 5000, False, True, 3, 10)
    expect((phi, integral, p) == ((1 << 17) - 10, -2560, 0), "closed block %r" % ((phi, integral, p),))

    # a sequencer load wins over integration
    phi, integral, p, clamped, bounded = lane.loop_filter(0, 700, 5000, True, True, 3, 2, load=0)
    expect(integral == 0, "load")


@check
def slip_detector_bursts():
    # F = 1, ACQ_SPAN = 4: a steady count of 2 gives A = 4, and a run of 20
    # enters the burst at the second edge, when A - LO = 18 >= 8
    for before, after, sign in ((100, -100, 1), (-100, 100, -1)):
        detector = lane.SlipDetector()
        detector.start(True, 2, before, 1)
        expect((detector.errors, detector.detector, detector.low, detector.high) == (4, 2 * before, 4, 4), "start")
        flags, ended = [], []
        inputs = [(2, before)] * 4 + [(20, after)] * 6 + [(2, after)] * 20
        for errors, z in inputs:
            result, _ = detector.step(True, errors, z, 1, 4)
            flags.append(detector.burst)
            if result is not None:
                ended.append(result)
        expect(flags.index(True) == 5, "burst enters at edge %d" % flags.index(True))
        expect(ended == [sign], "burst signs %r for z %d to %d" % (ended, before, after))
        expect(not flags[-1] and detector.low == 4 and detector.high > 30, "burst left, LO %d HI %d" % (
            detector.low, detector.high))


@check
def slip_detector_decays_to_zero():
    # F = 5 on a clean channel: LO = 0, a closure of 3 errors per block for 64
    # edges (HI 65), then error-free blocks. A must fall to 0 and the burst
    # end, where a floored decay would stop at 31, above the exit level of 16.
    detector = lane.SlipDetector()
    detector.start(True, 0, 0, 5)
    for errors in [3] * 64 + [0] * 400:
        detector.step(True, errors, 0, 5, 1)
    expect(detector.errors == 0 and not detector.burst and detector.high == 65,
           "A %d B %r HI %d" % (detector.errors, detector.burst, detector.high))


def acquisition_run(config, base, measure, settle, confirm_errors=None):
    # bursts of falling sum every 64 edges in the measure, a steady count of 2
    # after it, or confirm_errors(edge) from the end of the measure on
    acquisition = lane.Acquisition(config)
    actions = []
    for edge in range(measure + settle):
        k = edge % 64
        if edge < measure and 20 <= k < 28:
            inputs = (True, 20, 100 - 3 * k)
        elif edge < measure:
            inputs = (True, 2, 100 - 3 * k)
        else:
            inputs = (True, confirm_errors(edge) if confirm_errors else 2, 0)
        actions.append(acquisition.edge(config, base, *inputs, edge=edge))
    return acquisition, actions


def found(actions, kind):
    return [(edge, value) for edge, (action, value) in enumerate(actions) if action == kind]


@check
def acquisition_steps():
    # W = 256, pull-in 64, confirm 64, F = 1, ACQ_SPAN = 4: four bursts with a
    # falling sum load I0 + 4 * 2^17 at c = 255. With the reset CFG_CENTRE
    # (S = 4, L_EXT = 0) every bin holds 4, the run is all 16 bins and T = 64,
    # which SP' = 4 (c + 1) reaches at c = 79 of the Centre step (edge 335),
    # the first c >= C_F + 9 = 50 that gives it. Pull-in 336..399, and the
    # confirm 400..463 sums 128 against Rc = 32 << 2 plus a quarter.
    config = 0x00041000
    acquisition, actions = acquisition_run(config, 1000, 256, 208)
    expect(found(actions, lane.Acquisition.LOAD) == [(255, 1000 + (4 << 17))], "loads %r" % actions[255:256])
    expect(found(actions, lane.Acquisition.PASS) == [(463, None)], "passes %r" % found(actions, 1))
    centre = acquisition.centres[0]
    expect((centre["first"], centre["end"], centre["target"], centre["reference"]) == (256, 335, 64, 32),
           "centre %r" % centre)
    expect(acquisition.history[0]["confirms"] == [dict(end=463, burst=False, errors=128, limit=160)],
           "confirm %r" % acquisition.history[0]["confirms"])

    # a burst in the confirm starts a new measurement at the next edge
    acquisition, actions = acquisition_run(config, 0, 256, 208, lambda edge: 20 if 420 <= edge < 428 else 2)
    expect(not found(actions, lane.Acquisition.PASS), "confirm with a burst passed")
    expect(acquisition.measuring and acquisition.count == 0, "no new measurement after a failed confirm")

    # three errors per block stay below the burst entry but sum to 192 > 160,
    # so the confirm fails on its level and the Centre step comes next
    acquisition, actions = acquisition_run(config, 0, 256, 208, lambda edge: 3 if edge >= 400 else 2)
    expect(not found(actions, lane.Acquisition.PASS), "confirm above the reference passed")
    expect(acquisition.step_kind == lane.CENTRE and acquisition.count == 0, "no new Centre step after a level failure")
    expect(acquisition.history[0]["confirms"][0]["errors"] == 192, "confirm %r" % acquisition.history[0])

    # ACQ_MARGIN = 1 adds 64 to the limit and the same confirm passes
    acquisition, actions = acquisition_run(config | 1 << 28, 0, 256, 208, lambda edge: 3 if edge >= 400 else 2)
    expect(found(actions, lane.Acquisition.PASS) == [(463, None)], "ACQ_MARGIN 1: passes %r" % found(actions, 2))


@check
def acquisition_repeat():
    # ACQ_REPEAT = 3: four bursts measure again from the load at c = 0 of the
    # next measure, whose quiet window (N = 0) goes on to the Centre step
    config = 0x03041000
    acquisition, actions = acquisition_run(config, 1000, 256, 464)
    expect(found(actions, lane.Acquisition.LOAD) == [(255, 1000 + (4 << 17)), (511, 1000)],
           "loads %r" % found(actions, 1))
    expect(found(actions, lane.Acquisition.PASS) == [(719, None)], "passes %r" % found(actions, 2))
    expect([m["bursts"] for m in acquisition.history] == [4, 0], "counts %r" % acquisition.history)

    # ACQ_REPEAT = 5 is above the count, so the Centre step follows at once
    _, actions = acquisition_run(0x05041000, 1000, 256, 208)
    expect(found(actions, lane.Acquisition.PASS) == [(463, None)], "passes without a repeat %r" % found(actions, 2))


@check
def centre_pick_rules():
    z, x = 0, 9
    cases = [
        # longest run in the middle, odd length: centre of bin 7
        ([x] * 5 + [z] * 5 + [x] * 6, 4 * (2 * 5 + 5)),
        # even length: the boundary between the two middle bins
        ([x] * 4 + [z] * 8 + [x] * 4, 4 * (2 * 4 + 8)),
        # a run through bin 0 wraps, start 14, length 6: T = 4 * (34 mod 32)
        ([z] * 4 + [x] * 10 + [z] * 2, 8),
        # every bin equal: j0 = 0, L = 16
        ([3] * 16, 64),
    ]
    for bins, target in cases:
        smoothed, low, pick = lane.centre_pick(bins)
        expect(pick == target, "bins %r: T %d, expected %d (smoothed %r)" % (bins, pick, target, smoothed))
    # smoothing narrows a run by two bins on each side and keeps its middle
    bins = [x, x, x, z, z, z, z, z, x, x, x, x, x, x, x, x]
    smoothed, low, pick = lane.centre_pick(bins)
    expect(smoothed.count(0) == 1 and smoothed[5] == 0 and pick == 4 * (2 * 3 + 5), "one run: %r, T %d" % (
        smoothed, pick))
    # two runs of equal length at the minimum: the lower start wins
    bins = [x] * 16
    bins[2] = bins[3] = bins[10] = bins[11] = 0
    smoothed, low, pick = lane.centre_pick(bins)
    flags = [v == low for v in smoothed]
    expect(flags.count(True) == 4 and pick == 4 * (2 * 2 + 2), "two runs: %r, T %d" % (smoothed, pick))
    # the 5-bin weights 1, 2, 2, 2, 1
    smoothed, _, _ = lane.centre_pick([1] + [0] * 15)
    expect(smoothed == [2, 2, 1] + [0] * 11 + [1, 2], "weights %r" % smoothed)


def centre_eye(told, actual, slew_cfg, open_from=40, open_to=72):
    """A Centre step on counts that are 0 while the code that sampled the block
    had a slew phase in [open_from, open_to) and 10 otherwise, with the sampler
    actual edges behind the code and L_EXT = told."""
    acquisition = lane.Acquisition(0x00041000, told | slew_cfg << 4 | 1 << 12)
    acquisition.step_kind = lane.CENTRE
    slew = 1 << slew_cfg
    phases = {}
    for edge in range(600):
        if acquisition.step_kind != lane.CENTRE:
            break
        # slew phase of step cycle edge - actual, 0 before the step
        sampled = phases.get(edge - actual, 0)
        errors = 0 if open_from <= sampled < open_to else 10
        acquisition.edge(0x00041000, 0, True, errors, 0, edge=edge)
        phases[edge] = acquisition.slew_phase
    return acquisition


@check
def centre_bins_follow_latency():
    # an open eye over slew phases 40..71 is bins 5..8, so T = 56 at every S
    # when L_EXT matches the latency. Told 0 for 6, the pick moves by 6 S.
    for slew_cfg in (0, 1, 2):
        for lext in (0, 6):
            acquisition = centre_eye(lext, 10 + lext, slew_cfg)
            expect(acquisition.target == 56 and acquisition.step_kind == lane.PULL_IN
                   and acquisition.slew_phase == 56,
                   "S %d L_ext %d: T %d step %d SP %d" % (1 << slew_cfg, lext, acquisition.target,
                                                         acquisition.step_kind, acquisition.slew_phase))
        acquisition = centre_eye(0, 16, slew_cfg)
        # to within half a bin, since the shifted eye no longer fills whole bins
        expect(abs(acquisition.target - 56 - 6 * (1 << slew_cfg)) <= 4,
               "S %d, L_EXT 0 at latency 6: T %d" % (1 << slew_cfg, acquisition.target))


@check
def loop_filter_slew():
    phi, integral, p, clamped, bounded = lane.loop_filter(100, -512 * 256, 0, False, False, 3, 10, slew=4)
    expect((phi, integral, p, clamped) == (100 + 4096 - 512, -512 * 256, 0, False), "slew %d" % phi)
    phi, integral, p, clamped, bounded = lane.loop_filter(0, lane.INT_MAX, 0, False, False, 3, 10, slew=4)
    expect((phi, clamped) == (8192, True), "slew through the clamp: %d %r" % (phi, clamped))


# AGC EXIT

def agc_exits(differences, tolerance, judged=None, targets=None, reopen=()):
    """Edges at which the AGC exit rule holds, for one difference from the target of its edge per edge."""
    run, exits = (0, 0), []
    for edge, difference in enumerate(differences):
        target = targets[edge] if targets else 64
        if lane.agc_settled(run, tolerance, target):
            exits.append(edge)
        run = lane.agc_run_next(run, judged[edge] if judged else True, difference + target, edge in reopen)
    return exits


@check
def agc_exit_on_block_mean():
    # counts swinging by 25 either side settle on their mean, at the edge after the 32nd comparison
    swing = [25 if k % 2 else -25 for k in range(40)]
    expect(agc_exits(swing, 0)[:1] == [32], "swing: %s" % agc_exits(swing, 0))

    # a mean of exactly AGC_TOL / 4 passes, one count more fails and the next block starts at once
    expect(agc_exits([3] * 33, 12) == [32], "mean at the limit")
    ramp = [3] * 31 + [4] + [0] * 33
    expect(agc_exits(ramp, 12) == [64], "failed block: %s" % agc_exits(ramp, 12))
    expect(agc_exits([-3] * 31 + [-4] + [0] * 40, 12) == [64], "negative sum just over the limit")

    # edges without a comparison neither count nor clear a partial block
    judged = [k % 8 == 7 for k in range(8 * 33)]
    expect(agc_exits([1] * len(judged), 4, judged)[:1] == [8 * 31 + 8], "frames of 8 edges")

    # a full block that fails on an edge without a comparison is dropped
    judged = [True] * 32 + [False] + [True] * 32 + [False]
    expect(agc_exits([20] * 32 + [0] * 34, 12, judged) == [65], "dropped block")


@check
def agc_exit_after_target_write():
    # counts held at 64, then AGC_TARGET 150 from the 32nd comparison or 110 from the 31st
    for first, target in ((31, 150), (30, 110)):
        targets = [64] * first + [target] * 40
        differences = [0] * first + [-1 - target + 64] * 40
        expect(agc_exits(differences, 12, targets=targets) == [], "target %d: %s" % (
            target, agc_exits(differences, 12, targets=targets)))

    # a target written between two blocks of settled counts is judged from the next block on
    targets = [64] * 32 + [66] * 33
    differences = [0] * 32 + [-2] * 33
    expect(agc_exits(differences, 12, targets=targets) == [32, 64], "target within the limit")

    # a new AGC_MAG restarts the block, and its first comparison opens the next one
    expect(agc_exits([0] * 70, 12, reopen={20}) == [52], "AGC_MAG: %s" % agc_exits([0] * 70, 12, reopen={20}))


# WHOLE LANE

def write(edge, address, data):
    return lane.Transfer(edge, True, address, data)


def read(edge, address):
    return lane.Transfer(edge, False, address)


def clean_prbs_run(nsym, cycles, extra=()):
    # x = 16 a from PRBS31, so y = x, the slicer and the MLSE are exact
    symbols = prbs.prbs31_symbols(cycles * nsym, 0x2468ACE)
    adc = (16 * symbols).reshape(cycles, nsym)
    rst_n = np.arange(cycles) >= 3
    transfers = [write(10, reg.SHADOW0 + 4 * 16, (-32) & 0x1FF), write(12, reg.SHADOW0 + 4 * 18, 32)]
    edge = 14
    for i, level in enumerate((-48, -16, 16, 48)):
        transfers.append(write(edge, reg.SHADOW0 + 4 * (20 + i), level & 0x1FF))
        edge += 2
    transfers += [write(edge, reg.CMD, reg.CMD_LOAD), write(edge + 2, reg.CFG_MON, 0x00400000 | 1 << 12 | 1 | 8 << 4),
                  write(edge + 4, reg.CTRL, reg.CTRL_MANUAL)]
    transfers += list(extra)
    stimulus = lane.Stimulus(nsym, rst_n, rst_n, adc, transfers)
    return lane.Lane(nsym).run(stimulus), symbols, transfers


@check
def clean_channel_end_to_end():
    cycles = 400
    extra = [write(200, reg.CMD, reg.CMD_CNT_CLR), write(cycles - 40, reg.CMD, reg.CMD_CNT_SNAP),
             read(cycles - 30, reg.PRBS_BITS_LO),
             read(cycles - 28, reg.PRBS_ERRS_LO), read(cycles - 26, reg.STATUS), read(cycles - 24, reg.SNR)]
    model, symbols, transfers = clean_prbs_run(16, cycles, extra)
    sent = (symbols.reshape(cycles, 16) + 3) // 2
    valid = model.mlse_valid.copy()
    expect(valid[50:cycles - 30].all(), "blocks must be valid once loaded")
    valid[:50] = False
    expect(np.array_equal(model.y[valid], 16 * symbols.reshape(cycles, 16)[valid]), "y = x")
    expect(np.array_equal(model.decisions[valid], sent[valid]), "slicer decisions")
    expect(np.array_equal(model.mlse[valid], sent[valid]), "MLSE decisions")
    bits, errors, status, snr = (t.rdata for t in transfers[-4:])

    # cleared at edge 201, which keeps the count arriving there, and the snapshot
    # at edge 361 holds the counts of cycle 360: words counted at edges 201..360
    expect(errors == 0 and bits == 32 * 160, "PRBS bits %d errors %d" % (bits, errors))
    expect(status >> 8 & 1, "PRBS in sync, status 0x%x" % status)
    expect(snr == 2047, "error-free SNR code %d" % snr)


@check
def chunking_does_not_change_results():
    # a sequencer run with automatic LOADs, a restart and a soft reset
    nsym, cycles = 16, 1500
    rng = np.random.default_rng(21)
    symbols = rng.integers(0, 4, cycles * nsym) * 2 - 3
    adc = np.clip(15 * symbols + rng.integers(-6, 7, cycles * nsym), -64, 63).reshape(cycles, nsym)
    rst_n = np.arange(cycles) >= 2
    transfers = [write(8, reg.CFG_LOCK, 0x00120180), write(10, reg.TIMEOUT0, 0x00020002),
                 write(12, reg.CTRL, reg.CTRL_ENABLE | reg.CTRL_PIN_EN), write(700, reg.CMD, reg.CMD_RESTART),
                 write(900, reg.CTRL, reg.CTRL_ENABLE | reg.CTRL_SOFT_RESET), write(910, reg.CTRL, reg.CTRL_ENABLE),
                 write(1100, reg.CMD, reg.CMD_LOAD | reg.CMD_CAPTURE)]
    runs = []
    for chunk in (None, 1, 9):
        model = lane.Lane(nsym)
        if chunk:
            model.chunk = chunk
        stimulus = lane.Stimulus(nsym, rst_n, np.ones(cycles, dtype=bool), adc,
                                 [lane.Transfer(t.edge, t.write, t.address, t.data) for t in transfers])
        runs.append(model.run(stimulus).streams())
    states = set(runs[0]["loop"]["state"])
    expect(len(states) >= 3, "sequencer visits %s" % sorted(states))
    for other in runs[1:]:
        for name, fields in runs[0].items():
            for field, values in fields.items():
                expect(np.array_equal(values, other[name][field]), "%s.%s differs with chunking" % (name, field))


# LOCK WINDOWS

WINDOW = 64  # LOCK_WIN = 0
START = 100


def window_states(nsym, state, quiet, failing=(), windows=3, lol_count=1, lock_win=0, lowered=None, decimation=0,
                  length=None, writes=None, step=None, errors=None, prepare=None):
    """The sequencer alone from state entered at edge START, on blocks with NSYM / 8
    transitions (at least one) but one fewer at the window edges in quiet, and an error
    sum over ERR_MAX at those in failing. LOCK_WIN changes to lowered[1] before edge
    lowered[0] is judged. The sequencer's copy of DECIMATION is decimation, and writes
    maps a register to the value written after that copy was taken. step(i) and errors(i)
    give the proportional step and the error count of the edge i edges after START.
    prepare(model) may then set the timer and the window sums of a state entered long
    before. Returns the state after each of length edges, by default windows windows of
    64 << lock_win."""
    model = lane.Lane(nsym)
    model._reset_csr()
    model._reset_datapath(False)
    model.regs[reg.CTRL] = reg.CTRL_ENABLE
    model.regs[reg.CFG_LOCK] = lol_count << 12 | 24 << 4 | lock_win
    model.regs[reg.CFG_FFE] = model.regs[reg.CFG_FFE] & ~(3 << 16) | decimation << 16
    model.static = model._static_config()
    for address, value in (writes or {}).items():
        model.regs[address] = value
    model.state = state
    if prepare:
        prepare(model)
    edges = START + (length or windows * (WINDOW << lock_win))
    data = max(nsym // 8, 1)
    model.pd_valid = np.ones(edges, dtype=bool)
    model.trans = np.full(edges, data, dtype=np.int64)
    for edge in quiet:
        model.trans[START + edge - lane.LAT_LOOP] = data - 1
    model._slip_input = lambda edge: (True, 0, 0)
    states = []
    for edge in range(START, edges):
        if lowered and edge - START == lowered[0]:
            model.regs[reg.CFG_LOCK] = model.regs[reg.CFG_LOCK] & ~0xF | lowered[1]
        count = model.regs[reg.ERR_MAX] + 1 if edge - START in failing else errors(edge - START) if errors else 0
        model._sequence(edge, None, 0, step(edge - START) if step else 0, count, False, 0, False, 0)
        states.append(model.state)
    return states


@check
def window_needs_data():
    last = WINDOW - 1
    for nsym in (4, 16, 128):
        # up to 7 of the 63 judged edges may lack data, and the last edge is not judged
        states = window_states(nsym, lane.FFE_SLICER, list(range(10, 17)) + [last])
        expect(states[last - 1] == lane.FFE_SLICER and states[last] == lane.MLSE,
               "NSYM %d: 7 quiet edges must pass at edge %d, states %s" % (nsym, last, sorted(set(states))))
        # 8 refuse the window, and the next one passes
        states = window_states(nsym, lane.FFE_SLICER, range(10, 18))
        expect(states[last] == lane.FFE_SLICER and states[2 * WINDOW - 1] == lane.MLSE,
               "NSYM %d: 8 quiet edges must refuse the first window" % nsym)
        # a run of one level through the whole window
        states = window_states(nsym, lane.MLSE, range(WINDOW), windows=1)
        expect(lane.TRACK not in states, "NSYM %d: lock on a window without data" % nsym)


@check
def refused_window_keeps_failures():
    quiet = range(WINDOW, 2 * WINDOW)
    # fail, refused, fail: the run reaches LOL_COUNT = 2 at the third window
    states = window_states(16, lane.TRACK, quiet, failing=(5, 2 * WINDOW + 5), lol_count=2)
    expect(states[2 * WINDOW - 1] == lane.TRACK, "a refused window must not count as a failure")
    expect(states[3 * WINDOW - 1] == lane.SIGNAL_DETECT, "two failures around a refused window must restart")
    # fail, pass, fail: the pass clears the run
    states = window_states(16, lane.TRACK, (), failing=(5, 2 * WINDOW + 5), lol_count=2)
    expect(lane.SIGNAL_DETECT not in states, "a pass must clear the run of failures")
    # a window that lacks data and fails a loop criterion is a failure
    states = window_states(16, lane.TRACK, range(WINDOW), failing=(5,), lol_count=1, windows=1)
    expect(states[WINDOW - 1] == lane.SIGNAL_DETECT, "a failing window short of data must count")


@check
def lowered_lock_win_never_passes():
    # 1,000 quiet edges of LOCK_WIN 7 (L / 8 = 1,024), then LOCK_WIN 0 ends the window
    states = window_states(16, lane.MLSE, range(1200), windows=1, lock_win=7, lowered=(1000, 0))
    expect(states[1000] == lane.MLSE, "a window cut by LOCK_WIN 0 must not pass, state %d" % states[1000])
    expect(lane.TRACK not in states[:1200], "lock on one level after LOCK_WIN 0")
    expect(states[-1] == lane.TRACK, "no lock once data return")
    # 60 quiet edges of 100 at LOCK_WIN 3 (L / 8 = 64)
    states = window_states(16, lane.MLSE, range(60), windows=1, lock_win=3, lowered=(100, 0))
    expect(states[100] == lane.MLSE, "60 quiet edges of 100 must not pass after LOCK_WIN 0")
    # a window still short of the new L - 1 runs to it and passes on data
    states = window_states(16, lane.MLSE, (), windows=1, lock_win=3, lowered=(30, 0))
    expect(states[WINDOW - 2] == lane.MLSE and states[WINDOW - 1] == lane.TRACK,
           "a window lowered to LOCK_WIN 0 at edge 30 must pass at edge %d" % (WINDOW - 1))
    # in TRACK a cut window fails on a loop criterion and is refused otherwise
    states = window_states(16, lane.TRACK, (), failing=(5,), windows=1, lock_win=3, lowered=(100, 0))
    expect(states[99] == lane.TRACK and states[100] == lane.SIGNAL_DETECT,
           "a cut window that failed a loop criterion must count as a failure")
    states = window_states(16, lane.TRACK, range(200), windows=1, lock_win=3, lowered=(100, 0))
    expect(lane.SIGNAL_DETECT not in states, "a cut window short of data must not count as a failure")


@check
def mlse_window_scales_with_decimation():
    # LOCK_WIN 0 in MLSE: L = 64, 64, 128 and 256 at DECIMATION 0 to 3
    for decimation, length in ((0, 64), (1, 64), (2, 128), (3, 256)):
        states = window_states(16, lane.MLSE, (), decimation=decimation, length=length)
        expect(states[length - 2] == lane.MLSE and states[length - 1] == lane.TRACK,
               "DECIMATION %d: the MLSE window must pass at edge %d" % (decimation, length - 1))

        # quiet count limit L / 8
        limit = length // 8
        states = window_states(16, lane.MLSE, range(10, 10 + limit - 1), decimation=decimation, length=length)
        expect(states[length - 1] == lane.TRACK,
               "DECIMATION %d: %d quiet edges must pass" % (decimation, limit - 1))
        states = window_states(16, lane.MLSE, range(10, 10 + limit), decimation=decimation, length=2 * length)
        expect(states[length - 1] == lane.MLSE and states[2 * length - 2] == lane.MLSE
               and states[2 * length - 1] == lane.TRACK,
               "DECIMATION %d: %d quiet edges must refuse the first window only" % (decimation, limit))


@check
def mlse_lowered_lock_win_uses_the_mlse_window():
    # DECIMATION 3, LOCK_WIN 2: L = 1,024. LOCK_WIN 0 (L - 1 = 255) at edge 300 ends the
    # window unpassed, and the next window of 256 passes.
    states = window_states(16, lane.MLSE, range(200), decimation=3, lock_win=2, lowered=(300, 0), length=600)
    expect(lane.TRACK not in states[:556], "a window cut by LOCK_WIN 0 must not pass")
    expect(states[556] == lane.TRACK, "the window after the cut must pass at edge 556")
    # lowered at edge 100, still short of 255: the window runs to the new length
    states = window_states(16, lane.MLSE, (), decimation=3, lock_win=2, lowered=(100, 0), length=300)
    expect(states[254] == lane.MLSE and states[255] == lane.TRACK,
           "a window lowered to LOCK_WIN 0 at edge 100 must pass at edge 255")


@check
def mlse_timeout_scales_with_decimation():
    # every window fails, so only the timeout leaves the state
    timeout2 = reg.CONFIG[reg.TIMEOUT2][1] & ~0xFFFF
    for decimation, value, edges in ((3, 2, 512), (3, 0, 256), (2, 1, 128), (1, 1, 64), (3, 256, 65536)):
        states = window_states(16, lane.MLSE, (), failing=range(edges + 10), decimation=decimation,
                               length=edges + 10, writes={reg.TIMEOUT2: timeout2 | value})
        expect(states[edges - 2] == lane.MLSE and states[edges - 1] == lane.SIGNAL_DETECT,
               "DECIMATION %d, TO_MLSE %d: MLSE must time out at edge %d, first restart at %s" % (
                   decimation, value, edges - 1,
                   states.index(lane.SIGNAL_DETECT) if lane.SIGNAL_DETECT in states else None))


def expect_decimation_copy_held(copy, written):
    # DECIMATION written in MLSE: the MLSE window and TO_MLSE 1 keep the length of the copy
    length = 64 << max(copy - 1, 0)
    ffe = reg.CONFIG[reg.CFG_FFE][1] & ~(3 << 16) | written << 16
    states = window_states(16, lane.MLSE, (), decimation=copy, length=length, writes={reg.CFG_FFE: ffe})
    expect(states[length - 2] == lane.MLSE and states[length - 1] == lane.TRACK,
           f"the MLSE window must keep {length} edges")
    timeout2 = reg.CONFIG[reg.TIMEOUT2][1] & ~0xFFFF | 1
    states = window_states(16, lane.MLSE, (), failing=range(length + 44), decimation=copy, length=length + 44,
                           writes={reg.CFG_FFE: ffe, reg.TIMEOUT2: timeout2})
    expect(states[length - 2] == lane.MLSE and states[length - 1] == lane.SIGNAL_DETECT,
           f"TO_MLSE 1 must keep {length} edges")


@check
def decimation_copy_holds_outside_idle():
    expect_decimation_copy_held(3, 0)


@check
def mlse_variance_limit_scales_with_decimation():
    # P = 160 adds 100 to the phase variance at every judged edge: 25,500 over an MLSE
    # window of 256 at DECIMATION 3, 6,300 over a window of 64
    steady = lambda i: 160
    for pv_max, passed in ((6375, True), (6374, False)):
        states = window_states(16, lane.MLSE, (), decimation=3, length=256, step=steady,
                               writes={reg.PV_MAX: pv_max})
        expect((states[255] == lane.TRACK) == passed, "MLSE at DECIMATION 3, PV_MAX %d: sum 25,500 must %s" % (
            pv_max, "pass" if passed else "fail"))
    for state, following in ((lane.FFE_SLICER, lane.MLSE), (lane.TRACK, lane.TRACK)):
        for pv_max, passed in ((6300, True), (6299, False)):
            states = window_states(16, state, (), decimation=3, length=64, step=steady,
                                   writes={reg.PV_MAX: pv_max})
            expect((states[63] == following) == passed, "state %d at DECIMATION 3, PV_MAX %d: sum 6,300 must %s" % (
                state, pv_max, "pass" if passed else "fail"))


@check
def window_sums_fail_at_overflow():
    # P = +-4,080 adds 255^2 per edge with a net step near 0. In an MLSE window of
    # 2^17 edges (LOCK_WIN 9, DECIMATION 3) the largest PV_MAX allows 2^34 - 4, but a
    # sum past 2^32 must fail. TO_MLSE 0xFFFF outlasts the window.
    length = 1 << 17
    timeout2 = reg.CONFIG[reg.TIMEOUT2][1] | 0xFFFF
    for busy, passed in ((66000, True), (66100, False)):
        alternating = lambda i: (4080 if i % 2 else -4080) if i < busy else 0
        states = window_states(16, lane.MLSE, (), decimation=3, lock_win=9, length=length, step=alternating,
                               writes={reg.PV_MAX: 0xFFFFFFFF, reg.TIMEOUT2: timeout2})
        expect((states[length - 1] == lane.TRACK) == passed, "phase variance %d must %s" % (
            busy * 255 ** 2, "pass" if passed else "fail"))
    # the error sum at ERR_MAX 0xFFFF: 65,535 passes, 65,536 overflows
    for total, passed in ((65535, True), (65536, False)):
        counts = lambda i: total - 60 * 1000 if i == 0 else 1000 if i <= 60 else 0
        states = window_states(16, lane.MLSE, (), length=WINDOW, errors=counts, writes={reg.ERR_MAX: 0xFFFF})
        expect((states[WINDOW - 1] == lane.TRACK) == passed, "error sum %d must %s" % (
            total, "pass" if passed else "fail"))


@check
def ffe_slicer_and_track_ignore_decimation():
    for decimation in (0, 3):
        # 64-edge windows and a quiet limit of 8
        states = window_states(16, lane.FFE_SLICER, (), decimation=decimation, length=WINDOW)
        expect(states[WINDOW - 2] == lane.FFE_SLICER and states[WINDOW - 1] == lane.MLSE,
               "DECIMATION %d: the FFE_SLICER window must pass at edge %d" % (decimation, WINDOW - 1))
        states = window_states(16, lane.FFE_SLICER, range(10, 18), decimation=decimation, windows=2)
        expect(states[WINDOW - 1] == lane.FFE_SLICER and states[2 * WINDOW - 1] == lane.MLSE,
               "DECIMATION %d: 8 quiet edges must refuse the FFE_SLICER window" % decimation)
        states = window_states(16, lane.TRACK, (), failing=(5,), decimation=decimation, windows=1)
        expect(states[WINDOW - 2] == lane.TRACK and states[WINDOW - 1] == lane.SIGNAL_DETECT,
               "DECIMATION %d: a failing TRACK window must end at edge %d" % (decimation, WINDOW - 1))

        # TO_FFE_SLICER 2 times out after 128 edges
        timeout1 = reg.CONFIG[reg.TIMEOUT1][1] & 0xFFFF | 2 << 16
        states = window_states(16, lane.FFE_SLICER, (), failing=range(200), decimation=decimation, length=200,
                               writes={reg.TIMEOUT1: timeout1})
        expect(states[126] == lane.FFE_SLICER and states[127] == lane.SIGNAL_DETECT,
               "DECIMATION %d: FFE_SLICER must time out at edge 127" % decimation)


def late_in_window(count, timer=None, variance=0, quiet=0):
    """prepare of window_states: a window count, phase variance and quiet count so far, and
    a timer that is the count unless given."""
    def prepare(model):
        model.window_count = count
        model.window_variance = variance
        model.window_quiet = quiet
        model.window_lock = model.regs[reg.CFG_LOCK] & 0xF
        model.timer = count if timer is None else timer
    return prepare


@check
def mlse_timeout_at_its_edge_values():
    timeout2 = reg.CONFIG[reg.TIMEOUT2][1] & ~0xFFFF

    # TO_MLSE 0 acts as 1
    for decimation, edges in ((0, 64), (1, 64), (2, 128), (3, 256)):
        states = window_states(16, lane.MLSE, (), failing=range(edges + 10), decimation=decimation,
                               length=edges + 10, writes={reg.TIMEOUT2: timeout2})
        expect(states[edges - 2] == lane.MLSE and states[edges - 1] == lane.SIGNAL_DETECT,
               "DECIMATION %d, TO_MLSE 0: MLSE must time out at edge %d" % (decimation, edges - 1))

    # TO_MLSE 0xFFFF, 20 edges before its end
    for decimation in range(4):
        edges = 64 * 0xFFFF << max(decimation - 1, 0)
        states = window_states(16, lane.MLSE, (), failing=range(40), decimation=decimation, length=40,
                               writes={reg.TIMEOUT2: timeout2 | 0xFFFF}, prepare=late_in_window(0, timer=edges - 21))
        expect(states[19] == lane.MLSE and states[20] == lane.SIGNAL_DETECT,
               "DECIMATION %d, TO_MLSE 0xFFFF: MLSE must time out %d edges after entry" % (decimation, edges))


@check
def mlse_timeout_on_the_window_end_wins():
    # DECIMATION 3, LOCK_WIN 2: a window of 1,024 edges on passing data. At TO_MLSE 4 the
    # timeout falls on the edge that ends the window and wins over its pass.
    timeout2 = reg.CONFIG[reg.TIMEOUT2][1] & ~0xFFFF
    for value, edge, following in ((3, 767, lane.SIGNAL_DETECT), (4, 1023, lane.SIGNAL_DETECT),
                                   (5, 1023, lane.TRACK)):
        states = window_states(16, lane.MLSE, (), decimation=3, lock_win=2, length=1024,
                               writes={reg.TIMEOUT2: timeout2 | value})
        expect(states[edge - 1] == lane.MLSE and states[edge] == following,
               "TO_MLSE %d: state %d expected at edge %d, seen %d" % (value, following, edge, states[edge]))


@check
def longest_windows_at_lock_win_15():
    # entered 40 edges before the window ends, with the largest timeouts
    timeouts = {reg.TIMEOUT1: reg.CONFIG[reg.TIMEOUT1][1] | 0xFFFF0000,
                reg.TIMEOUT2: reg.CONFIG[reg.TIMEOUT2][1] | 0xFFFF}
    cases = ((lane.MLSE, 3, 1 << 23, lane.TRACK), (lane.MLSE, 2, 1 << 22, lane.TRACK),
             (lane.MLSE, 1, 1 << 21, lane.TRACK), (lane.FFE_SLICER, 3, 1 << 21, lane.MLSE))
    for state, decimation, length, following in cases:
        states = window_states(16, state, (), decimation=decimation, lock_win=15, length=40, writes=timeouts,
                               prepare=late_in_window(length - 40))
        expect(states[38] == state and states[39] == following,
               "state %d, DECIMATION %d: the window of %d edges must pass at its end" % (state, decimation, length))

        # quiet limit L / 8
        for quiet, passed in ((length // 8 - 2, True), (length // 8 - 1, False)):
            states = window_states(16, state, (10,), decimation=decimation, lock_win=15, length=40, writes=timeouts,
                                   prepare=late_in_window(length - 40, quiet=quiet))
            expect((states[39] == following) == passed, "state %d, DECIMATION %d: a quiet count of %d must %s" % (
                state, decimation, quiet + 1, "pass" if passed else "be refused"))

    # TRACK keeps 2^21 at DECIMATION 3
    states = window_states(16, lane.TRACK, (), failing=(5,), decimation=3, lock_win=15, length=40,
                           prepare=late_in_window((1 << 21) - 40))
    expect(states[38] == lane.TRACK and states[39] == lane.SIGNAL_DETECT,
           "a failing TRACK window of 2^21 edges must end at its last edge")


@check
def variance_limit_at_its_edge_values():
    # PV_MAX 0: a step below 16 adds nothing, one step of 16 fails the window
    for state, length, following in ((lane.MLSE, 256, lane.TRACK), (lane.FFE_SLICER, 64, lane.MLSE)):
        for bump, passed in ((15, True), (16, False)):
            states = window_states(16, state, (), decimation=3, length=length, writes={reg.PV_MAX: 0},
                                   step=lambda i: bump if i == 20 else -15)
            expect((states[length - 1] == following) == passed, "state %d, PV_MAX 0, one step of %d must %s" % (
                state, bump, "pass" if passed else "fail"))

    # P = 160 adds 100 at every judged edge: no scaling at 1 in 8 and 1 in 16, twice at 1 in 32
    for decimation, length, limit in ((0, 64, 6300), (1, 64, 6300), (2, 128, 6350)):
        for pv_max, passed in ((limit, True), (limit - 1, False)):
            states = window_states(16, lane.MLSE, (), decimation=decimation, length=length, step=lambda i: 160,
                                   writes={reg.PV_MAX: pv_max})
            expect((states[length - 1] == lane.TRACK) == passed, "MLSE at DECIMATION %d, PV_MAX %d must %s" % (
                decimation, pv_max, "pass" if passed else "fail"))

    # sums at the 32-bit limit, from 40 edges before the window end: 39 judged edges add 3,900
    timeouts = {reg.TIMEOUT1: reg.CONFIG[reg.TIMEOUT1][1] | 0xFFFF0000,
                reg.TIMEOUT2: reg.CONFIG[reg.TIMEOUT2][1] | 0xFFFF}
    top = (1 << 32) - 1
    cases = (
        (lane.MLSE, 3, 256, 0xFFFFFFFF, top, lane.TRACK, lane.MLSE),
        (lane.MLSE, 0, 64, 0xFFFFFFFF, top, lane.TRACK, lane.MLSE),
        (lane.FFE_SLICER, 3, 64, 0xFFFFFFFF, top, lane.MLSE, lane.FFE_SLICER),
        (lane.TRACK, 3, 64, 0xFFFFFFFF, top, lane.TRACK, lane.SIGNAL_DETECT),
        (lane.MLSE, 3, 256, 0x3FFFFFFF, 0xFFFFFFFC, lane.TRACK, lane.MLSE),
        (lane.MLSE, 3, 256, 0x40000001, top, lane.TRACK, lane.MLSE),
        (lane.MLSE, 0, 64, 0x3FFFFFFF, 0x3FFFFFFF, lane.TRACK, lane.MLSE),
    )
    for state, decimation, length, pv_max, limit, passing, failing in cases:
        for total, following in ((limit, passing), (limit + 1, failing)):
            writes = dict(timeouts)
            writes[reg.PV_MAX] = pv_max
            states = window_states(16, state, (), decimation=decimation, length=40, step=lambda i: 160,
                                   writes=writes, prepare=late_in_window(length - 40, variance=total - 3900))
            expect(states[39] == following, "state %d, DECIMATION %d, PV_MAX 0x%x: a sum of 0x%x must give state %d, "
                   "seen %d" % (state, decimation, pv_max, total, following, states[39]))


@check
def error_sum_overflow_in_every_state():
    # ERR_MAX 0xFFFF: 65,535 passes, 65,536 overflows and fails
    for state, passing, failing in ((lane.FFE_SLICER, lane.MLSE, lane.FFE_SLICER),
                                    (lane.TRACK, lane.TRACK, lane.SIGNAL_DETECT),
                                    (lane.MLSE, lane.TRACK, lane.MLSE)):
        for total, following in ((65535, passing), (65536, failing)):
            length = 256 if state == lane.MLSE else WINDOW
            counts = lambda i: total - 60 * 1000 if i == 0 else 1000 if i <= 60 else 0
            states = window_states(16, state, (), decimation=3, length=length, errors=counts,
                                   writes={reg.ERR_MAX: 0xFFFF})
            expect(states[length - 1] == following, "state %d: error sum %d must give state %d, seen %d" % (
                state, total, following, states[length - 1]))


@check
def lowered_lock_win_at_the_count():
    # MLSE at DECIMATION 3, LOCK_WIN 2 lowered to 0 (L - 1 = 255): lowered before edge 254
    # the window runs to 255 and passes, lowered at 255 it ends there unpassed
    for edge, passed in ((254, True), (255, False)):
        states = window_states(16, lane.MLSE, (), decimation=3, lock_win=2, lowered=(edge, 0), length=600)
        expect((states[255] == lane.TRACK) == passed, "MLSE, LOCK_WIN 0 from edge %d: the window must %s at "
               "edge 255" % (edge, "pass" if passed else "end unpassed"))
        if not passed:
            expect(lane.TRACK not in states[:511] and states[511] == lane.TRACK,
                   "the window after the cut must pass at edge 511")

    # at DECIMATION 1 X is 0: LOCK_WIN 1 lowered to 0 at edge 63 ends the window there
    for edge, passed in ((62, True), (63, False)):
        states = window_states(16, lane.MLSE, (), decimation=1, lock_win=1, lowered=(edge, 0), length=200)
        expect((states[63] == lane.TRACK) == passed, "MLSE at DECIMATION 1, LOCK_WIN 0 from edge %d: the window "
               "must %s at edge 63" % (edge, "pass" if passed else "end unpassed"))

    # TRACK at DECIMATION 3 uses L without X: LOCK_WIN 1 lowered to 0 at edge 100 ends a
    # failed window at once
    states = window_states(16, lane.TRACK, (), failing=(5,), decimation=3, lock_win=1, lowered=(100, 0), length=200)
    expect(states[99] == lane.TRACK and states[100] == lane.SIGNAL_DETECT,
           "TRACK at DECIMATION 3: the cut window must fail at edge 100")


@check
def decimation_copy_loads_only_in_idle():
    model = lane.Lane(16)
    model._reset_csr()
    model._reset_datapath(False)
    model.pd_valid = np.ones(200, dtype=bool)
    model.trans = np.full(200, 2, dtype=np.int64)
    model._slip_input = lambda edge: (True, 0, 0)
    model.regs[reg.CFG_LOCK] &= ~0xF
    ffe = reg.CONFIG[reg.CFG_FFE][1] & ~(3 << 16)
    edge = START

    def step(decimation, ctrl, command=0):
        nonlocal edge
        model.regs[reg.CFG_FFE] = ffe | decimation << 16
        model.regs[reg.CTRL] = ctrl
        model._sequence(edge, None, command, 0, 0, False, 0, False, 0)
        edge += 1
        return model.state, model._mlse_scale(), model._window_length(lane.MLSE)

    # in IDLE every edge loads
    expect(step(3, 0) == (lane.IDLE, 2, 256), "DECIMATION 3 in IDLE")
    expect(step(0, 0) == (lane.IDLE, 0, 64), "DECIMATION 0 in IDLE")
    expect(step(2, reg.CTRL_ENABLE) == (lane.SIGNAL_DETECT, 1, 128), "the edge leaving IDLE must load DECIMATION 2")

    # held through writes and a restart
    for _ in range(3):
        expect(step(3, reg.CTRL_ENABLE) == (lane.SIGNAL_DETECT, 1, 128), "DECIMATION 3 written in SIGNAL_DETECT")
    expect(step(3, reg.CTRL_ENABLE, reg.CMD_RESTART) == (lane.SIGNAL_DETECT, 1, 128) and model.retry == 1,
           "a restart must keep the copy")
    expect(step(3, 0) == (lane.IDLE, 1, 128), "the edge entering IDLE must keep the copy")
    expect(step(3, 0) == (lane.IDLE, 2, 256), "the first edge in IDLE must load DECIMATION 3")


@check
def decimation_write_in_mlse_keeps_a_short_window():
    expect_decimation_copy_held(0, 3)


def alpha_states(state, alpha, settle, windows=2, change=None):
    """The sequencer alone from state entered at edge START on data that passes every loop
    criterion, with the alpha accumulator alpha(c) in the cycle before the edge c edges after
    START. The sequencer judges it one edge later. ALPHA_SETTLE changes to change[1] in the
    cycle before edge change[0]."""
    model = lane.Lane(16)
    model._reset_csr()
    model._reset_datapath(False)
    model.regs[reg.CTRL] = reg.CTRL_ENABLE
    model.regs[reg.CFG_LOCK] = settle << 16 | 1 << 12 | 24 << 4
    model.state = state
    model.alpha_input = alpha(0)
    model.settle_input = settle
    edges = START + windows * WINDOW
    model.pd_valid = np.ones(edges, dtype=bool)
    model.trans = np.full(edges, 2, dtype=np.int64)
    model._slip_input = lambda edge: (True, 0, 0)
    states = []
    for edge in range(START, edges):
        model.bank[reg.K_ALPHA] = alpha(edge - START)
        if change and edge - START == change[0]:
            model.regs[reg.CFG_LOCK] = model.regs[reg.CFG_LOCK] & ~0xF0000 | change[1] << 16
        model._sequence(edge, None, 0, 0, 0, False, 0, False, 0)
        states.append(model.state)
    return states


@check
def alpha_settle_window():
    base = 16 << 10
    rising = lambda c: base + 16 * min(c, WINDOW - 1)
    dither = lambda c: base + 256 * (c % 2)
    # a converging alpha refuses the window, and the next one, alpha still, passes
    states = alpha_states(lane.MLSE, rising, 8)
    expect(states[WINDOW - 1] == lane.MLSE and states[2 * WINDOW - 1] == lane.TRACK,
           "rising alpha must hold MLSE for one window, states %s" % sorted(set(states)))
    expect(alpha_states(lane.MLSE, dither, 4)[WINDOW - 1] == lane.TRACK, "a dither of 256 must pass at 4")
    expect(alpha_states(lane.MLSE, dither, 3)[WINDOW - 1] == lane.MLSE, "a dither of 256 must be refused at 3")
    expect(alpha_states(lane.MLSE, rising, 0)[WINDOW - 1] == lane.TRACK, "ALPHA_SETTLE = 0 must never refuse")
    expect(alpha_states(lane.FFE_SLICER, rising, 1)[WINDOW - 1] == lane.MLSE, "FFE_SLICER must ignore alpha")
    expect(set(alpha_states(lane.TRACK, rising, 1)) == {lane.TRACK}, "TRACK must ignore alpha")

    # alpha of cycle u - 2 at edge u: a jump two cycles before the last judged edge counts,
    # one cycle later it falls on the unjudged last edge
    for first, judged in ((WINDOW - 3, True), (WINDOW - 2, False)):
        jump = lambda c: base + (4096 if c >= first else 0)
        passed = alpha_states(lane.MLSE, jump, 8)[WINDOW - 1] == lane.TRACK
        expect(passed != judged, "a jump from cycle %d must %sbe judged" % (first, "" if judged else "not "))

    # ALPHA_SETTLE through its copy: written in the cycle before edge e, first used at edge e + 1
    for edge, used in ((WINDOW - 3, True), (WINDOW - 2, False)):
        passed = alpha_states(lane.MLSE, rising, 8, change=(edge, 0))[WINDOW - 1] == lane.TRACK
        expect(passed == used, "ALPHA_SETTLE 0 before edge %d must %sreach the last judged edge" % (
            edge, "" if used else "not "))


@check
def zero_signal_limits_act_as_one():
    # LOS_BLOCKS = SD_BLOCKS = 0 on clean words: no loss of signal and no LOS event
    model, _, transfers = clean_prbs_run(16, 200, [write(40, reg.CFG_LOS, 0x00000108), write(42, reg.IRQ_RAW, 0x1FF),
                                                   read(150, reg.IRQ_RAW), read(152, reg.STATUS)])
    events, status = (t.rdata for t in transfers[-2:])
    expect(not events & reg.IRQ_LOS and not status >> 5 & 1, "LOS_BLOCKS 0 on a clean signal: IRQ_RAW 0x%x, "
           "STATUS 0x%x" % (events, status))
    # all-zero words with both limits 0: loss of signal, and no signal detected
    nsym, cycles = 16, 300
    rst_n = np.arange(cycles) >= 2
    adc = np.zeros((cycles, nsym), dtype=np.int64)
    transfers = [write(8, reg.CFG_LOS, 0x00000108), write(10, reg.TIMEOUT0, 0x00400040),
                 write(12, reg.CTRL, reg.CTRL_ENABLE), read(200, reg.STATUS)]
    lane.Lane(nsym).run(lane.Stimulus(nsym, rst_n, np.ones(cycles, dtype=bool), adc, transfers))
    status = transfers[-1].rdata
    expect(status & 7 == lane.SIGNAL_DETECT and status >> 5 & 1,
           "SD_BLOCKS 0 without signal: STATUS 0x%x" % status)


@check
def lowered_limits_raise_their_events():
    # all-zero words, so the run without signal grows by one a cycle and every
    # SIGNAL_DETECT stay times out after 64 cycles
    nsym, cycles = 16, 700
    rst_n = np.arange(cycles) >= 2
    adc = np.zeros((cycles, nsym), dtype=np.int64)
    transfers = [write(8, reg.CFG_LOS, 0x04C80108), write(10, reg.IRQ_RAW, 0x1FF), read(60, reg.IRQ_RAW),
                 write(62, reg.CFG_LOS, 0x040A0108), read(66, reg.IRQ_RAW), read(67, reg.STATUS),
                 write(70, reg.RETRY_LIMIT, 200), write(72, reg.TIMEOUT0, 0x00400001),
                 write(74, reg.CTRL, reg.CTRL_ENABLE), read(600, reg.IRQ_RAW), read(602, reg.STATUS),
                 write(604, reg.RETRY_LIMIT, 2), read(608, reg.IRQ_RAW)]
    stimulus = lane.Stimulus(nsym, rst_n, np.ones(cycles, dtype=bool), adc, transfers)
    lane.Lane(nsym).run(stimulus)
    before, after, status, retry_before, retry_status, retry_after = (t.rdata for t in transfers if not t.write)
    expect(not before & reg.IRQ_LOS, "LOS event before LOS_BLOCKS was lowered, IRQ_RAW 0x%x" % before)
    expect(status >> 5 & 1 and after & reg.IRQ_LOS, "lowered LOS_BLOCKS: IRQ_RAW 0x%x" % after)
    expect(retry_status >> 16 >= 5 and not retry_before & reg.IRQ_RETRY_LIMIT,
           "retries %d, IRQ_RAW 0x%x" % (retry_status >> 16, retry_before))
    expect(retry_after & reg.IRQ_RETRY_LIMIT, "lowered RETRY_LIMIT: IRQ_RAW 0x%x" % retry_after)


@check
def limit_writes_reach_the_flags_one_edge_later():
    # all-zero words, so the run without signal is 60 at edge 62 and grows by one a cycle
    nsym, cycles = 16, 700
    rst_n = np.arange(cycles) >= 2
    adc = np.zeros((cycles, nsym), dtype=np.int64)
    transfers = [write(8, reg.CFG_LOS, 0x04C80108), write(10, reg.IRQ_RAW, 0x1FF),
                 write(12, reg.IRQ_ENABLE, reg.IRQ_LOS), write(62, reg.CFG_LOS, 0x040A0108),
                 read(64, reg.STATUS), read(65, reg.STATUS),
                 write(70, reg.RETRY_LIMIT, 200), write(72, reg.TIMEOUT0, 0x00400001),
                 write(74, reg.CTRL, reg.CTRL_ENABLE), write(600, reg.IRQ_ENABLE, reg.IRQ_RETRY_LIMIT),
                 write(604, reg.RETRY_LIMIT, 2)]
    model = lane.Lane(nsym).run(lane.Stimulus(nsym, rst_n, np.ones(cycles, dtype=bool), adc, transfers))
    irq = model.out["irq"]
    status = [t.rdata for t in transfers if not t.write]

    # LOS_BLOCKS written at edge 62 sets LOS in cycle 63, and IRQ_RAW at edge 64
    expect(not status[0] >> 5 & 1 and status[1] >> 5 & 1,
           "STATUS.LOS of cycles 62 and 63: %d %d" % (status[0] >> 5 & 1, status[1] >> 5 & 1))
    expect(irq[62:66].tolist() == [0, 0, 1, 1], "irq of cycles 62 to 65 %s" % irq[62:66].tolist())

    # RETRY_LIMIT written at edge 604 sets REACH in cycle 605
    expect(irq[604:608].tolist() == [0, 0, 1, 1], "irq of cycles 604 to 607 %s" % irq[604:608].tolist())


@check
def manual_controls_follow_the_copies():
    # T1, preset 6 above its target, moves at every valid block while the threshold group adapts.
    # CTRL.MANUAL at edge 120 reaches the controls of cycle 121, used at edge 122, and MANUAL 0
    # at edge 160 stops it after edge 161.
    extra = [write(60, reg.CTRL, 0), write(62, reg.SHADOW0 + 4 * (reg.K_THR0 + 1), 6), write(64, reg.CMD, reg.CMD_LOAD),
             write(66, reg.MANUAL, reg.MAN_THR_EN), write(120, reg.CTRL, reg.CTRL_MANUAL),
             write(160, reg.MANUAL, 0)]
    model, _, _ = clean_prbs_run(16, 200, extra)
    threshold = model.bank_at[:, reg.K_THR0 + 1]
    moved = np.flatnonzero(np.diff(threshold[100:200])) + 101
    expect(len(moved) and moved[0] == 122 and moved[-1] == 161,
           "T1 moves at edges %d to %d, expected 122 to 161" % (moved[0], moved[-1]) if len(moved) else
           "T1 never moves")


@check
def pin_condition_from_the_cycle_before():
    # controls at edge 81 from the MANUAL of edge 80, and the gate of erx_adapt one edge later
    k = 2
    extra = [write(60, reg.CTRL, reg.CTRL_MANUAL | reg.CTRL_PIN_EN), write(80, reg.MANUAL, reg.MAN_TAP_EN),
             write(120, reg.FREEZE, 1 << k), write(140, reg.FREEZE, 0), write(160, reg.CTRL, reg.CTRL_MANUAL)]
    model, _, _ = clean_prbs_run(16, 200, extra)
    pin = model.pin_ok_at.astype(int)
    expect(pin[78:86].tolist() == [0] * 4 + [1] * 4, "pin of cycles 78 to 85 %s" % pin[78:86].tolist())
    expect(pin[118:124].tolist() == [1] * 3 + [0] * 3, "pin of cycles 118 to 123 %s" % pin[118:124].tolist())
    expect(pin[138:144].tolist() == [0] * 3 + [1] * 3, "pin of cycles 138 to 143 %s" % pin[138:144].tolist())
    expect(pin[158:164].tolist() == [1] * 3 + [0] * 3, "pin of cycles 158 to 163 %s" % pin[158:164].tolist())


@check
def small_builds_run():
    for nsym in (4, 8):
        model, symbols, _ = clean_prbs_run(nsym, 300)
        sent = (symbols.reshape(300, nsym) + 3) // 2
        valid = model.mlse_valid.copy()
        valid[:60] = False
        expect(valid.sum() > 200, "NSYM %d valid blocks" % nsym)
        expect(np.array_equal(model.mlse[valid], sent[valid]), "NSYM %d MLSE decisions" % nsym)


# UNIT VECTORS

@check
def unit_vectors_are_well_formed():
    import tempfile
    from model import vectors
    fields = {"ffe_in": 7, "ffe_out": 11, "mlse_in": 6, "mlse_out": 6, "cdr_in": 18, "cdr_out": 10}
    with tempfile.TemporaryDirectory() as folder:
        for unit in ("ffe", "mlse", "cdr"):
            vectors.main([unit, folder, "--nsym", "4", "--cycles", "600", "--seed", "5"])
        for name, count in fields.items():
            with open(os.path.join(folder, name + ".vec")) as handle:
                lines = [line.split() for line in handle]
            expect(len(lines) == 600, "%s: %d lines" % (name, len(lines)))
            expect(all(len(line) == count for line in lines), "%s: field count" % name)
            expect([int(line[0], 16) for line in lines] == list(range(600)), "%s: cycle numbers" % name)
        with open(os.path.join(folder, "mlse_out.vec")) as handle:
            valid = sum(int(line.split()[1], 16) for line in handle)
        expect(valid > 300, "MLSE vectors have %d valid blocks" % valid)


def main():
    failed = 0
    for function in CHECKS:
        try:
            function()
            print("pass  %s" % function.__name__)
        except Exception:
            failed += 1
            print("FAIL  %s" % function.__name__)
            traceback.print_exc()
    print("%d passed, %d failed" % (len(CHECKS) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
