import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import floating, prbs  # noqa: E402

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
