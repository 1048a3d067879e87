import argparse
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import closed_loop
from . import floating

CASES = closed_loop.CASES
POINTS_PER_UI = closed_loop.POINTS_PER_UI
KINDS = ("offset", "gain", "skew")


# SAMPLE STATISTICS OF ONE SAMPLING PHASE
# Every slice sees the same symbol windows and the same noise draws, so the
# slices differ only by their own mismatch and the fixed point of the rules
# is that of the expectations, not of one draw's sample means. Each window is
# also used negated, which makes the pool exactly zero-mean.

class Pool:
    def __init__(self, pulse, count=1 << 13, noise=0.01, seed=1):
        self.pulse = np.concatenate([pulse, [0.0, 0.0]])
        self.points = len(pulse)
        self.span = -(-self.points // POINTS_PER_UI) + 2
        rng = np.random.default_rng(seed)
        symbols = (2 * rng.integers(0, 4, (count, self.span + 1)) - 3).astype(np.float64)
        self.symbols = np.concatenate([symbols, -symbols])
        noise_draws = noise * rng.standard_normal(count)
        self.noise = np.concatenate([noise_draws, -noise_draws])

    def analog(self, instant):
        """Noise-free channel output at instant UI, with symbol k of a window sent at k UI."""
        k = np.arange(self.span + 1)
        offset = (instant - k) * POINTS_PER_UI
        base = np.floor(offset).astype(np.int64)
        fraction = offset - base
        inside = (base >= 0) & (base < self.points)
        base = np.where(inside, base, self.points)
        taps = np.where(inside, self.pulse[base] + fraction * (self.pulse[base + 1] - self.pulse[base]), 0.0)
        return self.symbols @ taps


def adc_words(pool, instant, gain, offset, quantize=True):
    value = gain * (pool.analog(instant) + pool.noise) + offset
    if quantize:
        return np.clip(np.floor(value + 0.5), -64, 63)
    return value


# EXPECTED-VALUE FIXED POINT
# The specification's rules with real-valued trims and no rounding. A trim
# takes code times its DAC step off the slice's mismatch, and one sweep moves
# each code by the estimate times 2^(6 - s) for offset and gain (estimates in
# LSB) and 2^(10 - s) for skew (estimate as a sign-agreement fraction).

TRIM_STEPS = (0.125, 0.002, 0.001)  # LSB, fraction, UI per code
CODE_RANGE = (-32, 31)


class Mismatch:
    """Offsets in LSB, gain errors as fractions, skews in UI."""

    def __init__(self, offset, gain, skew):
        self.offset = np.asarray(offset, dtype=float)
        self.gain = np.asarray(gain, dtype=float)
        self.skew = np.asarray(skew, dtype=float)

    @staticmethod
    def random(nslice, offset=3.0, gain=0.04, skew=0.02, seed=1):
        rng = np.random.default_rng(seed)
        return Mismatch(rng.uniform(-offset, offset, nslice), rng.uniform(-gain, gain, nslice),
                        rng.uniform(-skew, skew, nslice))


def residuals(mismatch, codes):
    """rms of the offset (LSB), gain (%) and skew (% UI) left after the trims, gain and skew
    about their mean over the slices, which belongs to the lane's AGC and CDR."""
    offset = mismatch.offset - codes[0] * TRIM_STEPS[0]
    gain = mismatch.gain - codes[1] * TRIM_STEPS[1]
    skew = mismatch.skew - codes[2] * TRIM_STEPS[2]
    return (float(np.sqrt(np.mean(offset ** 2))), 100 * float(np.std(gain)), 100 * float(np.std(skew)))


def estimates(pool, mismatch, codes, phase, gain_base, quantize=True):
    """Expected per-slice mean (LSB), mean absolute deviation about the mean less the all-slice
    figure (LSB) and sign-agreement fraction of each pair (slice i with slice i + 1, the last
    with slice 0 of the next word)."""
    nslice = len(mismatch.offset)
    offset = mismatch.offset - codes[0] * TRIM_STEPS[0]
    gain = gain_base * (1.0 + mismatch.gain - codes[1] * TRIM_STEPS[1])
    skew = mismatch.skew - codes[2] * TRIM_STEPS[2]
    early = [adc_words(pool, pool.span - 1 + phase + skew[i], gain[i], offset[i], quantize) for i in range(nslice)]
    mean = np.array([np.mean(w) for w in early])
    centre = np.floor(mean + 0.5)
    signs = [w >= c for w, c in zip(early, centre)]
    absolute = np.array([np.mean(np.abs(w - c)) for w, c in zip(early, centre)])
    agreement = np.zeros(nslice)
    for i in range(nslice):
        j = (i + 1) % nslice
        later = adc_words(pool, pool.span + phase + skew[j], gain[j], offset[j], quantize)
        agreement[i] = np.mean(signs[i] == (later >= centre[j]))
    return mean, absolute - np.mean(absolute), agreement


def sweep_moves(errors, shifts, polarity):
    """Code moves of one sweep from the offset, gain and skew errors."""
    offset, gain, agreement = errors
    skew = np.roll(agreement, 1) - agreement
    if polarity:
        skew = -skew
    return [offset * 2.0 ** (6 - shifts[0]), gain * 2.0 ** (6 - shifts[1]), skew * 2.0 ** (10 - shifts[2])]


def fixed_point(pool, mismatch, phase, gain_base, shifts=(6, 6, 6), polarity=True, quantize=True, sweeps=400,
                targets=(0.15, 0.3, 0.4)):
    """Runs the rules on expected estimates for a number of sweeps. Returns the real-valued codes,
    the residual after every sweep and the first sweep from which each kind stays within its
    target."""
    nslice = len(mismatch.offset)
    codes = [np.zeros(nslice) for _ in KINDS]
    history = []
    for _ in range(sweeps):
        errors = estimates(pool, mismatch, codes, phase, gain_base, quantize)
        moves = sweep_moves(errors, shifts, polarity)
        for kind in range(3):
            codes[kind] = np.clip(codes[kind] + moves[kind], CODE_RANGE[0], CODE_RANGE[1] + 1023.0 / 1024)
        for kind in (1, 2):
            codes[kind] = codes[kind] - np.mean(codes[kind])
        history.append(residuals(mismatch, codes))
    reached = []
    for kind in range(3):
        above = [n for n, values in enumerate(history) if values[kind] > targets[kind]]
        reached.append(above[-1] + 2 if above else 1)
        if above and above[-1] == len(history) - 1:
            reached[-1] = None
    return codes, history, reached


# SAMPLED LOOP WITHOUT QUANTIZATION
# The same rules on sampled rounds of the ADC model (one group of all slices),
# with real-valued codes. It settles to the residual that estimation noise
# leaves for a round length and shifts, which bounds the fixed-point block.

def sampled_loop(pulse_name, mismatch, phase, shifts, log2_round=10, sweeps=40, polarity=True, noise=0.01, seed=1):
    fixed = closed_loop.read_fixed(pulse_name)
    pulse = floating.read_pulse(os.path.join(CASES, "pulse_%s.txt" % pulse_name))
    nslice = len(mismatch.offset)
    length = 1 << log2_round
    channel = closed_loop.Channel(pulse, (sweeps * (length + 1) + 64) * nslice, "random", noise, seed)
    adc = closed_loop.Adc(channel, nslice, 0.0, channel.span + phase, fixed["gain"], trim_steps=(1.0, 100.0, 100.0))
    adc.offset, adc.gain_error, adc.skew = mismatch.offset, mismatch.gain, mismatch.skew
    codes = [np.zeros(nslice) for _ in KINDS]
    history = []
    block = 0
    for _ in range(sweeps):
        for kind in range(3):
            adc.trims[kind].code = codes[kind] * TRIM_STEPS[kind]
        words, _ = adc.sample(np.arange(block, block + length + 1), np.zeros(length + 1, dtype=np.int64),
                              np.full(length + 1, 32))
        block += length + 1
        words = words.astype(float)
        mean = np.mean(words[:length], axis=0)
        centre = np.floor(mean + 0.5)
        absolute = np.mean(np.abs(words[:length] - centre[None, :]), axis=0)
        signs = (words >= centre[None, :]).reshape(-1)
        agreement = np.mean((signs[:-1] == signs[1:])[:length * nslice].reshape(length, nslice), axis=0)
        moves = sweep_moves((mean, absolute - np.mean(absolute), agreement), shifts, polarity)
        for kind in range(3):
            codes[kind] = np.clip(codes[kind] + moves[kind], CODE_RANGE[0], CODE_RANGE[1] + 1023.0 / 1024)
        for kind in (1, 2):
            codes[kind] = codes[kind] - np.mean(codes[kind])
        history.append(residuals(mismatch, codes))
    return codes, history


def optimum_phase(pulse_name, noise=0.01):
    """Sampling phase, in UI from the pulse peak, at which the float MMSE equalizer is best."""
    fixed = closed_loop.read_fixed(pulse_name)
    pulse = floating.read_pulse(os.path.join(CASES, "pulse_%s.txt" % pulse_name))
    gain = fixed["gain"]
    _, best = floating.phase_sweep(pulse, noise ** 2 + 1.0 / (12 * gain * gain), int(fixed["main_cursor"]))
    return ((best + 64) % 128 - 64) / 128.0


def main():
    parser = argparse.ArgumentParser(description="Float bounds of the TI-ADC calibration")
    parser.add_argument("--pulse", default="14db")
    parser.add_argument("--nslice", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--phase", type=float, help="sampling phase from the pulse peak, UI (default: optimum)")
    parser.add_argument("--noise", type=float, default=0.01)
    parser.add_argument("--shifts", default="5,6,2", help="SHIFT_OFFSET, SHIFT_GAIN, SHIFT_SKEW")
    parser.add_argument("--sweeps", type=int, default=200)
    parser.add_argument("--no-quantize", action="store_true", help="leave out the ADC's own rounding")
    parser.add_argument("--sampled", action="store_true", help="also run the rules on sampled rounds")
    parser.add_argument("--log2-round", type=int, default=10, help="K of the sampled rounds")
    args = parser.parse_args()
    fixed = closed_loop.read_fixed(args.pulse)
    pulse = floating.read_pulse(os.path.join(CASES, "pulse_%s.txt" % args.pulse))
    phase = optimum_phase(args.pulse, args.noise) if args.phase is None else args.phase
    shifts = tuple(int(v) for v in args.shifts.split(","))
    mismatch = Mismatch.random(args.nslice, seed=args.seed)
    pool = Pool(pulse, noise=args.noise, seed=args.seed)
    print("pulse %s, sampling phase %+.3f UI, start: offset %.3f LSB, gain %.3f %%, skew %.3f %% UI rms" % (
        (args.pulse, phase) + residuals(mismatch, [np.zeros(args.nslice)] * 3)))
    _, history, reached = fixed_point(pool, mismatch, phase, fixed["gain"], shifts, quantize=not args.no_quantize,
                                      sweeps=args.sweeps)
    for sweep in sorted(set([1, 2, 5, 10, 20, 50, 100, 200, 500, args.sweeps])):
        if sweep <= len(history):
            print("sweep %4d: offset %.4f LSB, gain %.4f %%, skew %.4f %% UI rms" % ((sweep,) + history[sweep - 1]))
    print("within the targets from sweep: offset %s, gain %s, skew %s" % tuple(reached))
    if args.sampled:
        _, history = sampled_loop(args.pulse, mismatch, phase, shifts, args.log2_round, args.sweeps,
                                  noise=args.noise, seed=args.seed)
        tail = np.array(history[len(history) // 2:])
        print("sampled rounds, K = %d: mean over the last %d sweeps: offset %.4f LSB, gain %.4f %%, skew %.4f %% UI"
              % ((args.log2_round, len(tail)) + tuple(np.sqrt(np.mean(tail ** 2, axis=0)))))


if __name__ == "__main__":
    main()
