import argparse
import os
import sys

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import closed_loop as cl
from . import datapath as dp
from . import floating

NSYM = 128
UPDATE_LAT = 28
NOISE = 0.03
MU_ACQ = (2, 4, 4)   # taps, alpha, levels at the reset CFG_MU

# erx_adapt as it was (whole levels in E) and with the tracking votes
DESIGNS = {
    "whole": dict(level_bits=0, mu_trk=(0, 2, 0)),
    "votes": dict(level_bits=2, mu_trk=(0, 0, 0), gear=(True, True, False), alpha_centre=True, alpha_every=64,
                  vote_delay=16384),
}


def db(signal, error):
    return 10.0 * np.log10(signal / error)


class Link:
    """ADC samples of one test channel at a fixed phase, and the aligned symbols."""

    def __init__(self, name, cycles, phase=None, noise=NOISE, seed=1, unit=None):
        fixed = cl.read_fixed(name)
        self.cursor = int(fixed["main_cursor"])
        self.unit = int(fixed["target_u"]) if unit is None else unit
        self.gain = fixed["gain"]
        pulse = floating.read_pulse(os.path.join(cl.CASES, "pulse_%s.txt" % name))
        self.pulse = pulse
        self.noise_var = noise ** 2 + 1.0 / (12 * self.gain ** 2)
        self.sweep, best = floating.phase_sweep(pulse, self.noise_var, self.cursor)
        self.best = best
        self.phase = best if phase is None else phase
        channel = cl.Channel(pulse, (cycles + 4) * NSYM, "prbs", noise, seed)
        adc = cl.Adc(channel, NSYM, 0.0, channel.span + self.phase / 128.0, self.gain)
        # a few hundred blocks at a time keep the waveform sums small
        words = []
        for first in range(0, cycles + 2, 256):
            blocks = np.arange(first, min(first + 256, cycles + 2))
            words.append(adc.sample(blocks, np.zeros(len(blocks)), np.full(len(blocks), 32))[0].reshape(-1))
        self.x = np.concatenate(words)

        # symbols[n] is the main symbol of x(n), so the fit finds a delay of 0
        peak = int(np.argmax(np.abs(floating.cursors(pulse, self.phase))))
        shift = channel.span - peak
        self.symbols = channel.levels[shift:shift + len(self.x)]
        self.delay = floating.find_delay(self.x[:200000], self.symbols[:200000], search=8)
        self.windows = sliding_window_view(np.concatenate([np.zeros(16, dtype=np.int64), self.x]), 16)

    def rows(self, position):
        # row j holds x(n + m - j)
        return self.windows[position + self.cursor + 1][..., ::-1]

    def positions(self, first, last, decimation=16):
        cycle = np.arange(first, last)
        offset = cycle % decimation
        return (cycle[:, None] * NSYM + offset[:, None]
                + decimation * np.arange(NSYM // decimation)[None, :])

    def mmse(self, first, last, alpha):
        lo, hi = first * NSYM, last * NSYM
        return floating.mmse_from_samples(self.x[lo:hi], self.symbols[lo:hi], self.cursor, unit=self.unit,
                                          alpha=alpha, delay=self.delay)


class Loop:
    """Sign-sign loops of erx_adapt over the decimated positions of every cycle.

    float_y skips y's rounding, float_taps feeds the FFE from the tap
    accumulators instead of their 10-bit fields, and adapt_levels or
    adapt_alpha False holds the levels at U (2i - 3) or alpha at its start.
    level_bits is the fraction of the levels in E, gear the tracking votes of
    taps, alpha and levels."""

    def __init__(self, link, alpha, taps, float_y=False, float_taps=False, adapt_taps=True, adapt_levels=True,
                 adapt_alpha=True, level_bits=0, mu_acq=MU_ACQ, mu_trk=(0, 2, 0), latency=UPDATE_LAT,
                 decimation=16, gear=None, alpha_every=1, alpha_centre=False, vote_delay=0):
        self.link = link
        self.unit = link.unit
        self.float_y, self.float_taps = float_y, float_taps
        self.adapt = (adapt_taps, adapt_alpha, adapt_levels)
        self.level_bits = level_bits
        self.mu_acq, self.mu_trk = mu_acq, mu_trk
        self.latency = latency
        self.decimation = decimation
        self.gear = gear
        self.alpha_every = alpha_every
        self.alpha_centre = alpha_centre
        self.vote_delay = vote_delay
        self.voting = False
        self.tap_acc = np.round(np.asarray(taps, dtype=float) * 64).astype(np.int64) + 32
        self.alpha_acc = int(round(alpha * 64)) << 10 | 512
        self.level_acc = (self.unit * (2 * np.arange(4) - 3)) << 7 | 64
        self.alpha_fixed = alpha

    def _fields(self):
        taps = (self.tap_acc - 32) / 64.0 if self.float_taps else (self.tap_acc >> 6).astype(float)
        alpha = self.alpha_acc >> 10
        levels = self.level_acc >> (7 - self.level_bits)
        return taps, alpha, levels

    def _alpha(self, step):
        value = int(np.clip(self.alpha_acc + step, 0, 48 << 10 | 1023))
        if self.voting and self.alpha_centre and value >> 10 != self.alpha_acc >> 10:
            value = (value >> 10) << 10 | 512
        self.alpha_acc = value

    def run(self, cycles, track_from, measure_from, record=None):
        link, unit = self.link, self.unit
        self.record = []
        pending = [None] * (self.latency + 1)
        taps_trace = []
        alpha_trace = []
        signal = error = 0.0
        for cycle in range(cycles):
            slot = cycle % len(pending)
            if pending[slot] is not None:
                tap_step, alpha_step, level_step = pending[slot]
                self.tap_acc += tap_step
                self._alpha(alpha_step)
                self.level_acc += level_step
            taps, alpha, levels = self._fields()
            if record is not None:
                self.record.append((self.tap_acc[record] - 32) / 64.0)
            track = cycle >= track_from
            self.voting = cycle >= track_from + self.vote_delay
            mu = self.mu_trk if track else self.mu_acq

            position = link.positions(cycle, cycle + 1, self.decimation)[0]
            rows = link.rows(position)
            current = link.symbols[position - link.delay]
            previous = link.symbols[position - link.delay - 1]
            acc = rows @ taps
            y = acc / 128.0 if self.float_y else np.clip(dp.rounded_shift(acc.astype(np.int64), 7), -256, 255)

            # tap and alpha error against the unit target
            a_code = alpha if self.adapt[1] else None
            if self.float_y and self.float_taps:
                alpha_value = alpha / 64.0 if a_code is not None else self.alpha_fixed
                target = unit * (current + alpha_value * previous)
            else:
                alpha_code = alpha if a_code is not None else int(round(self.alpha_fixed * 64))
                target = unit * current + dp.rounded_shift((alpha_code * unit * previous).astype(np.int64), 6)
            sign_e = np.sign(y - target)

            # detection error against the expected levels
            index = ((current + 3) // 2).astype(int)
            index_prev = ((previous + 3) // 2).astype(int)
            if self.adapt[2] or self.adapt[1]:
                scale = 1 << self.level_bits
                alpha_code = alpha if self.adapt[1] else int(round(self.alpha_fixed * 64))
                if self.adapt[2]:
                    lv = levels.astype(np.int64)
                else:
                    lv = (unit * (2 * np.arange(4) - 3)) * scale
                expected = (lv[index] + dp.rounded_shift(alpha_code * lv[index_prev], 6)) / scale
            else:
                expected = unit * (current + self.alpha_fixed * previous)
            detection = y - expected

            tap_step = np.zeros(16, dtype=np.int64)
            alpha_step = 0
            level_step = np.zeros(4, dtype=np.int64)
            if self.adapt[0]:
                total = -(sign_e[:, None] * np.sign(rows)).sum(axis=0).astype(np.int64)
                if self.voting and self.gear is not None and self.gear[0]:
                    total = np.sign(total)
                tap_step = total << mu[0]
            if self.adapt[1] and (not self.voting or cycle % self.alpha_every == 0):
                total = int(np.sum(sign_e * np.sign(previous)))
                if self.voting and self.gear is not None and self.gear[1]:
                    total = int(np.sign(total))
                alpha_step = total << mu[1]
            if self.adapt[2]:
                signs = np.sign(detection)
                total = np.array([int(np.sum(signs[index == i])) for i in range(4)], dtype=np.int64)
                if self.voting and self.gear is not None and self.gear[2]:
                    total = np.sign(total)
                level_step = total << mu[2]
            pending[slot] = (tap_step, alpha_step, level_step)
            if self.latency == 0:
                pending[slot] = None
                self.tap_acc += tap_step
                self._alpha(alpha_step)
                self.level_acc += level_step

            if cycle >= measure_from:
                signal += float(np.sum(expected * expected))
                error += float(np.sum(detection * detection))
                taps_trace.append((self.tap_acc - 32) / 64.0)
                alpha_trace.append(alpha)
        self.snr = db(signal, error)
        self.mean_taps = np.mean(taps_trace, axis=0)
        self.tap_rms = float(np.sqrt(np.mean(np.var(np.array(taps_trace), axis=0))))
        self.alpha_codes = np.bincount(np.array(alpha_trace), minlength=49)
        return self


def fixed_snr(link, taps, alpha, first, last, float_y=True):
    position = link.positions(first, last).reshape(-1)
    acc = link.rows(position) @ np.asarray(taps, dtype=float)
    y = acc / 128.0 if float_y else np.clip(np.floor(acc / 128.0 + 0.5), -256, 255)
    target = link.unit * (link.symbols[position - link.delay] + alpha * link.symbols[position - link.delay - 1])
    return db(np.sum(target * target), np.sum((y - target) ** 2))


def budget(name, design, cycles=50000, track_from=8000, window=8192, seed=1, unit=None):
    """Loss of each cause against the float MMSE equalizer, the others ideal."""
    link = Link(name, cycles, seed=seed, unit=unit)
    measure = cycles - window
    rules = DESIGNS[design]

    # everything adapting, from the MMSE taps of the first blocks
    start = link.mmse(0, 4000, 0.25).taps * 128
    full = Loop(link, 0.25, start, **rules).run(cycles, track_from, measure)
    alpha = int(np.argmax(full.alpha_codes)) / 64.0
    w = link.mmse(measure, cycles, alpha).taps * 128
    reference = fixed_snr(link, w, alpha, measure, cycles)

    def rerun(track=track_from, **options):
        return Loop(link, alpha, w, **dict(rules, **options)).run(cycles, track, measure)

    items = [("y rounding to 9 bits", reference - fixed_snr(link, w, alpha, measure, cycles, float_y=False)),
             ("tap quantization to 10 bits", reference - fixed_snr(link, np.round(w), alpha, measure, cycles))]

    # sign-sign taps alone: their mean against MMSE, then the dither about it
    ideal = dict(float_y=True, float_taps=True, adapt_levels=False, adapt_alpha=False)
    taps = rerun(**ideal)
    mean = fixed_snr(link, taps.mean_taps, alpha, measure, cycles)
    quiet = rerun(latency=0, **ideal)
    items += [("sign-sign bias against MMSE", reference - mean),
              ("tap dither at the tracking steps", mean - quiet.snr),
              ("decimation, block sums and update latency", quiet.snr - taps.snr)]

    # levels and alpha alone, on the MMSE taps and at the tracking steps from the start,
    # because held taps cannot follow an acquisition step of alpha
    held = dict(float_y=True, float_taps=True, adapt_taps=False, track=0)
    items += [("level toggling", reference - rerun(adapt_alpha=False, **held).snr),
              ("alpha toggling", reference - rerun(adapt_levels=False, **held).snr),
              ("phase the pin holds", phase_loss(link, taps.mean_taps))]
    return dict(link=link, alpha=alpha, reference=reference, full=full.snr, items=items,
                total=sum(value for _, value in items), tap_rms=taps.tap_rms)


def phase_loss(link, mean_taps):
    # c_(m-1) of the sign-sign taps against the MMSE c_(m-1) at each phase
    # moves the pinned phase by their difference over the slope of c_(m-1)
    noise = link.noise_var
    cursor = link.cursor
    scale = 128.0 / link.gain
    ref_best = floating.mmse_from_pulse(link.pulse, link.best, noise, cursor, unit=link.unit)
    bias = mean_taps[cursor - 1] - ref_best.taps[cursor - 1] * scale
    near = [floating.mmse_from_pulse(link.pulse, link.best + d, noise, cursor, unit=link.unit)
            for d in (-2, 2)]
    slope = (near[1].taps[cursor - 1] - near[0].taps[cursor - 1]) * scale / 4.0
    shift = -bias / slope if slope else 0.0
    phase = int(round(link.best + shift))
    return link.sweep[link.best] - link.sweep[int(np.clip(phase, 0, 127))]


def float_ser(name, noise, cycles=18000, seed=3, alpha=0.25):
    # float Viterbi SER on the bit-true y of the MMSE taps, for choosing an SER test's noise
    link = Link(name, cycles, noise=noise, seed=seed)
    taps = np.round(link.mmse(0, 4000, alpha).taps * 128)
    position = np.arange(2000 * NSYM, (cycles - 2) * NSYM)
    y = np.clip(np.floor(link.rows(position) @ taps / 128.0 + 0.5), -256, 255)
    decided = floating.viterbi(y, link.unit * floating.LEVELS, alpha)
    sent = ((link.symbols[position - link.delay] + 3) // 2).astype(int)
    return float(np.mean(decided != sent)), len(position)


def follow(name, design, cycles=16000, shift=38):
    # cycles until c_(m-1) comes within 3 LSB of its MMSE value when the taps start
    # from the MMSE taps of a phase shift codes earlier, at the tracking steps throughout
    link = Link(name, cycles)
    cursor = link.cursor
    earlier = floating.mmse_from_pulse(link.pulse, link.phase - shift, link.noise_var, cursor, unit=link.unit,
                                       alpha=0.25)
    target = link.mmse(0, 4000, 0.25).taps[cursor - 1] * 128
    loop = Loop(link, 0.25, earlier.taps * 128 / link.gain, **dict(DESIGNS[design], vote_delay=0))
    loop.run(cycles, 0, cycles - 1, record=cursor - 1)
    trace = np.array(loop.record)
    inside = np.nonzero(np.abs(trace - target) <= 3)[0]
    return (int(inside[0]) if len(inside) else None), trace[::1000]


def replay(folder):
    # the model's last SNR reading on a logged run's samples and register writes, and the run's own
    from .lane import Lane
    from .logs import Trace
    from . import registers as reg
    trace = Trace(folder)
    stimulus = trace.stimulus()
    Lane(trace.nsym).run(stimulus)
    read = [t for t in stimulus.transfers if not t.write and t.address == reg.SNR][-1]

    def db_code(value):
        value &= 0xFFF
        return (value - 4096 if value >= 2048 else value) / 16.0
    return db_code(read.rdata), db_code(read.seen[0])


def main():
    parser = argparse.ArgumentParser(description="SNR loss by cause against the float MMSE equalizer.")
    parser.add_argument("channels", nargs="*", default=["08db", "14db", "20db"])
    parser.add_argument("--design", choices=sorted(DESIGNS), default="votes")
    parser.add_argument("--unit", type=int, help="target unit U in place of the channel's own")
    parser.add_argument("--cycles", type=int, default=50000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ser", type=float, nargs="+", metavar="NOISE",
                        help="print the float Viterbi SER at these noise settings instead")
    parser.add_argument("--follow", action="store_true",
                        help="print how fast c_(m-1) follows a phase step of 38 codes instead")
    parser.add_argument("--replay", metavar="FOLDER", nargs="+",
                        help="print the model's SNR reading on logged runs instead")
    args = parser.parse_args()
    for folder in args.replay or []:
        model, logged = replay(folder)
        print("%s: SNR register %.2f dB in the model, %.2f dB logged" % (folder, model, logged), flush=True)
    if args.replay:
        return
    for name in args.channels if args.follow else []:
        cycles, trace = follow(name, args.design)
        print("%s, %s: c_(m-1) within 3 LSB after %s cycles, every 1,000 cycles %s" % (
            name, args.design, cycles, " ".join("%.1f" % value for value in trace)), flush=True)
    for name in args.channels if args.ser and not args.follow else []:
        for noise in args.ser:
            print("%s noise %g: float Viterbi SER %.3g over %d symbols" % ((name, noise) + float_ser(name, noise)),
                  flush=True)
    for name in args.channels if not (args.ser or args.follow) else []:
        result = budget(name, args.design, args.cycles, seed=args.seed, unit=args.unit)
        link = result["link"]
        print("%s, %s, U %d, phase %d/128, alpha %.3f: float MMSE %.2f dB, all adapting %.2f dB, gap %.2f dB" % (
            name, args.design, link.unit, link.phase, result["alpha"], result["reference"], result["full"],
            result["reference"] - result["full"]), flush=True)
        for label, value in result["items"]:
            print("  %-44s %5.2f dB" % (label, value))
        print("  %-44s %5.2f dB" % ("sum", result["total"]))
        print("  tap rms about the mean, taps alone: %.2f LSB" % result["tap_rms"], flush=True)


if __name__ == "__main__":
    main()
