import argparse
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import datapath as dp
from . import floating
from . import lane
from . import prbs
from . import registers as reg

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases")
POINTS_PER_UI = 128
SYMBOL_RATE = 53.125e9
PEAK_UI = 8
# CFG_ACQ that the testbench programs below NSYM = 128
SMALL_ACQ = 0x00015332
CHUNK = 8  # a VGA code reaches the ADC 9 + L_ext cycles after the block it was computed from


def read_fixed(name):
    fixed = {"coef": [0] * reg.NCOEF}
    with open(os.path.join(CASES, "fixed_%s.txt" % name)) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            key, index, value = words[0], int(words[1]), float(words[2])
            if key == "coef":
                fixed["coef"][index] = int(value)
            else:
                fixed[key] = value
    return fixed


# CHANNEL, PHASE INTERPOLATOR, VGA AND ADC

class Channel:
    def __init__(self, pulse, count, source="prbs", noise=0.01, seed=1):
        self.pulse = np.concatenate([pulse, [0.0, 0.0]])
        self.points = len(pulse)
        self.span = -(-self.points // POINTS_PER_UI)
        rng = np.random.default_rng(seed)
        if source == "prbs":
            self.levels = prbs.prbs31_symbols(count, seed=int(rng.integers(1, 1 << 31))).astype(np.float64)
        else:
            self.levels = (2 * rng.integers(0, 4, count) - 3).astype(np.float64)
        self.noise = noise
        self.noise_rng = np.random.default_rng(seed ^ 0x4E4F4953)

    def waveform(self, instants):
        position = instants * POINTS_PER_UI
        base = np.floor(position).astype(np.int64)
        fraction = position - base
        first = np.floor(instants).astype(np.int64)
        symbol = first[:, None] - np.arange(self.span + 1)[None, :]
        offset = base[:, None] - symbol * POINTS_PER_UI
        inside = (symbol >= 0) & (offset < self.points)
        offset = np.where(inside, offset, self.points)
        value = self.pulse[offset] + fraction[:, None] * (self.pulse[offset + 1] - self.pulse[offset])
        level = np.where(inside, self.levels[np.clip(symbol, 0, len(self.levels) - 1)], 0.0)
        return np.sum(level * value, axis=1)


TRIM_OFFSET, TRIM_GAIN, TRIM_SKEW = range(3)


class TrimDac:
    """Per-slice trim DACs of one kind: a signed code per slice, a step and a code range.
    A code c takes c steps off the slice's mismatch."""

    def __init__(self, nsym, step, minimum=-32, maximum=31):
        self.step = step
        self.minimum = minimum
        self.maximum = maximum
        self.code = np.zeros(nsym, dtype=np.int64)
        self.clamps = 0

    def write(self, slice_index, code):
        applied = min(max(int(code), self.minimum), self.maximum)
        self.clamps += applied != code
        self.code[slice_index] = applied

    def value(self):
        """Correction of every slice, in LSB for offset, as a fraction for gain and in UI for skew."""
        return self.code * self.step


class Adc:
    """Phase interpolator, VGA and ADC as the testbench models them.

    Slice i adds offset[i] LSB, scales by 1 + gain_error[i] and samples skew[i] UI late,
    each less its trim DAC's correction. Trim steps are in LSB, percent and percent of a UI."""

    def __init__(self, channel, nsym, ppm=0.0, start_offset=0.0, gain_base=8.0, sj_pp=0.0, sj_freq=1e6,
                 sj_phase=0.0, trim_steps=(0.125, 0.2, 0.1)):
        self.channel = channel
        self.nsym = nsym
        self.ppm = ppm
        self.start_offset = start_offset
        self.gain_base = gain_base
        self.sj_pp = sj_pp
        self.sj_freq = sj_freq
        self.sj_phase = sj_phase
        self.unwrapped = None
        self.last_code = 0
        self.amplitude = 1.0
        self.offset = np.zeros(nsym)
        self.gain_error = np.zeros(nsym)
        self.skew = np.zeros(nsym)
        self.trims = [TrimDac(nsym, trim_steps[TRIM_OFFSET]), TrimDac(nsym, trim_steps[TRIM_GAIN] / 100.0),
                      TrimDac(nsym, trim_steps[TRIM_SKEW] / 100.0)]

    def residual(self, kind):
        """Mismatch left after the trims: offset in LSB, gain as a fraction, skew in UI."""
        base = (self.offset, self.gain_error, self.skew)[kind]
        return base - self.trims[kind].value()

    def follow(self, code):
        if self.unwrapped is None:
            self.unwrapped = code
        else:
            self.unwrapped += ((code - self.last_code + 64) & 127) - 64
        self.last_code = code
        return self.unwrapped

    def sample(self, blocks, codes, vga_codes):
        """ADC words of blocks, each sampled with its code and VGA code; returns words and slice-0 instants."""
        unwrapped = np.array([self.follow(int(code)) for code in codes], dtype=np.float64)
        n = blocks[:, None] * self.nsym + np.arange(self.nsym)[None, :]
        instants = (n + unwrapped[:, None] / POINTS_PER_UI) * (1.0 - self.ppm * 1e-6)
        if self.sj_pp:
            instants += 0.5 * self.sj_pp * np.sin(2 * np.pi * self.sj_freq * n / SYMBOL_RATE + self.sj_phase)
        instants += self.start_offset
        instants += self.residual(TRIM_SKEW)[None, :]
        gain = self.gain_base * 10.0 ** ((np.asarray(vga_codes, dtype=np.float64) - 32) * 0.25 / 20.0)
        wave = self.channel.waveform(instants.reshape(-1)).reshape(instants.shape)
        if self.channel.noise:
            wave = wave + self.channel.noise * self.channel.noise_rng.standard_normal(wave.shape)
        value = gain[:, None] * (1.0 + self.residual(TRIM_GAIN))[None, :] * self.amplitude * wave
        value = value + self.residual(TRIM_OFFSET)[None, :]
        words = np.clip(np.floor(value + 0.5), -64, 63).astype(np.int64)
        return words, instants[:, 0]


# LANE SIDE

def auto_registers(nsym, fixed, lext=0):
    """Register values as the testbench's automatic acquisition programs them."""
    regs = {address: value for address, (_, value) in reg.CONFIG.items()}
    shift = (128 // nsym).bit_length() - 1
    cdr = regs[reg.CFG_CDR]
    for field in range(4):
        gain = (cdr >> (4 * field)) & 0xF
        cdr = (cdr & ~(0xF << (4 * field))) | (max(gain - shift, 0) << (4 * field))
    regs[reg.CFG_CDR] = (cdr & ~0xFF0000) | ((nsym // 8) << 16)
    mu = regs[reg.CFG_MU]
    for field in range(3):
        raised = shift - 1 if field == 0 and shift else shift
        step = min(((mu >> (4 * field)) & 7) + raised, 7)
        mu = (mu & ~(7 << (4 * field))) | step << (4 * field)
    regs[reg.CFG_MU] = mu
    regs[reg.CFG_FFE] = int(fixed["main_cursor"]) | int(fixed["target_u"]) << 8
    scaled = lambda value, minimum: max(value * nsym // 128, minimum)
    regs[reg.CFG_AGC] = (regs[reg.CFG_AGC] & 0xFFFF0000) | int(fixed["agc_target"]) << 8 | int(fixed["agc_mag"])
    regs[reg.CFG_LOS] = (regs[reg.CFG_LOS] & 0xFFFF00FF) | scaled(16, 2) << 8
    regs[reg.ERR_MAX] = scaled(regs[reg.ERR_MAX], 4)
    regs[reg.CFG_LOCK] = (regs[reg.CFG_LOCK] & ~0xFF0) | (3 * int(fixed["target_u"]) // 4) << 4
    regs[reg.CFG_ACQ] = acq_register(nsym)
    regs[reg.CFG_CENTRE] = centre_register(lext)
    return regs


def acq_register(nsym, window=None, pull=None, confirm=None, smooth=None, span=None, repeat=None, margin=None):
    """CFG_ACQ: the reset value at NSYM = 128 and the testbench's value below, with fields replaced."""
    config = reg.CONFIG[reg.CFG_ACQ][1] if nsym == 128 else SMALL_ACQ
    for value, shift, width in ((window, 0, 3), (pull, 4, 4), (confirm, 8, 4), (smooth, 12, 3), (span, 16, 8),
                                 (repeat, 24, 4), (margin, 28, 4)):
        if value is not None:
            config = (config & ~(((1 << width) - 1) << shift)) | value << shift
    return config


def centre_register(lext, slew=None, passes=None, tolerance=None):
    """CFG_CENTRE: the reset value with L_EXT set to the outside latency, as the testbench writes it."""
    config = reg.CONFIG[reg.CFG_CENTRE][1] & ~7 | lext & 7
    for value, shift in ((slew, 4), (passes, 8), (tolerance, 12)):
        if value is not None:
            config = (config & ~(3 << shift)) | value << shift
    return config


def auto_presets(fixed, shape, alpha=16):
    """Presets as the testbench writes them: the taps of the equalizer of channel shape (the
    channel itself, or another one for a detuned preset), scaled so that the main tap gives the
    target unit at the channel's nominal gain, and a preset alpha."""
    cursor, unit = int(fixed["main_cursor"]), int(fixed["target_u"])
    # the testbench's int'() rounds to nearest, after its own + 0.5
    main = int(np.floor(128.0 * unit / fixed["gain"] + 1.0))
    presets = [0] * reg.NCOEF
    if shape:
        generic = read_fixed(shape)["coef"]
        offset = int(read_fixed(shape)["main_cursor"]) - cursor
        for j in range(16):
            if 0 <= j + offset < 16:
                presets[j] = int(np.floor(generic[j + offset] * main / generic[cursor + offset] + 0.5))
    presets[cursor] = main
    presets[reg.K_ALPHA] = alpha
    for j in range(3):
        presets[reg.K_THR0 + j] = (2 * j - 2) * unit
    for i in range(4):
        presets[reg.K_LVL0 + i] = (2 * i - 3) * unit
    return presets


class ClosedLoop:
    """The lane's FFE, slicer, CDR, AGC and CDR_COARSE acquisition closed over the device models.

    The coefficients stay at their presets (no adaptation), so a run covers the
    AGC and CDR_COARSE states and the loop after them."""

    def __init__(self, nsym=128, pulse="14db", ppm=0.0, phase=0.0, lext=6, noise=0.01, source="prbs",
                 sj_pp=0.0, sj_freq=1e6, seed=1, cycles=12000, regs=None, coefficients=None, agc=True,
                 manual=False, agc_exit=True):
        self.nsym = nsym
        self.cycles = cycles
        self.lext = lext
        fixed = read_fixed(pulse)
        self.fixed = fixed
        self.regs = regs if regs is not None else auto_registers(nsym, fixed, lext)
        self.coefficients = list(coefficients if coefficients is not None else auto_presets(fixed, pulse))
        pulse_response = floating.read_pulse(os.path.join(CASES, "pulse_%s.txt" % pulse))
        count = int(cycles * nsym * (1 + abs(ppm) * 1e-6)) + 64 * nsym
        self.channel = Channel(pulse_response, count, source, noise, seed)
        rng = np.random.default_rng(seed * 7919 + 11)
        self.adc = Adc(self.channel, nsym, ppm, self.channel.span + phase, fixed["gain"], sj_pp, sj_freq,
                       2 * np.pi * rng.random())
        self.agc_enabled = agc
        self.agc_exit = agc_exit
        self.manual = manual

    # DATAPATH OF A RUN OF BLOCKS

    def _datapath(self, first, last):
        """y, decisions, z, trans, level flags and errors of blocks first .. last - 1."""
        nsym = self.nsym
        c = self.coefficients
        cursor = self.cursor
        taps = np.tile(np.array(c[:16], dtype=np.int64), (last - first, 1))
        start = first * nsym + 16 - (dp.TAPS - 1)
        region = self.padded[start:start + (last - first) * nsym + dp.TAPS - 1 + cursor]
        y, _ = dp.ffe(region, taps, cursor, nsym)
        thresholds = np.tile(np.array(c[16:19], dtype=np.int64), (last - first, 1))
        alpha = np.full(last - first, c[reg.K_ALPHA], dtype=np.int64)
        levels = np.tile(np.array(c[20:24], dtype=np.int64), (last - first, 1))
        alpha_level = dp.alpha_terms(alpha, levels)
        decisions, u = dp.slicer(y, thresholds, alpha_level, self.carry_d)
        z_pd, trans = dp.phase_detector(decisions, u, self.carry_d, self.carry_u)
        previous = np.concatenate([[self.carry_d], decisions.reshape(-1)[:-1]]).reshape(decisions.shape)
        self.carry_d, self.carry_u = int(decisions[-1, -1]), int(u[-1, -1])
        self.z_pd[first:last] = z_pd
        self.trans[first:last] = trans
        self.inner[first:last] = np.any((decisions == 1) | (decisions == 2), axis=1)
        self.outer[first:last] = np.any((decisions == 0) | (decisions == 3), axis=1)

        # detection errors at the decimated positions of the slicer-directed mode
        blocks = np.arange(first, last)
        offsets = (blocks + lane.SOURCE_CYCLE) & 63
        mask = (np.arange(nsym)[None, :] % self.decimation) == (offsets[:, None] % self.decimation)
        level4 = 4 * levels
        alpha4 = dp.alpha_quarters(alpha, level4)
        expected = level4[0][decisions] + alpha4[0][previous]
        wrong = np.abs(4 * y - expected) > 4 * ((self.regs[reg.CFG_LOCK] >> 4) & 0xFF)
        self.errors[first:last] = np.sum(wrong & mask, axis=1)

        # slicer error count of erx_cdr over every symbol
        self.slicer_errors[first:last] = np.count_nonzero(
            np.abs(u - self.unit * (2 * decisions.astype(np.int64) - 3)) > (self.regs[reg.CFG_LOCK] >> 4) & 0xFF,
            axis=1)

    # RUN

    def run(self):
        nsym, cycles, lext = self.nsym, self.cycles, self.lext
        regs = self.regs
        self.cursor = min(max(regs[reg.CFG_FFE] & 7, 2), min(5, nsym))
        self.decimation = 8 << ((regs[reg.CFG_FFE] >> 16) & 3)
        self.unit = min((regs[reg.CFG_FFE] >> 8) & 0x3F, 40)
        words = np.zeros((cycles + CHUNK + 2, nsym), dtype=np.int64)
        self.padded = np.zeros(16 + (cycles + CHUNK + 4) * nsym, dtype=np.int64)
        self.z_pd = np.zeros(cycles + CHUNK + 2, dtype=np.int64)
        self.trans = np.zeros(cycles + CHUNK + 2, dtype=np.int64)
        self.inner = np.zeros(cycles + CHUNK + 2, dtype=bool)
        self.outer = np.zeros(cycles + CHUNK + 2, dtype=bool)
        self.errors = np.zeros(cycles + CHUNK + 2, dtype=np.int64)
        self.slicer_errors = np.zeros(cycles + CHUNK + 2, dtype=np.int64)
        self.carry_d, self.carry_u = 0, 0
        instants = np.zeros(cycles + CHUNK + 2)
        code = np.zeros(cycles, dtype=np.int64)
        vga = np.zeros(cycles, dtype=np.int64)
        integral_trace = np.zeros(cycles, dtype=np.int64)
        state_trace = np.zeros(cycles, dtype=np.int64)
        burst_trace = np.zeros(cycles, dtype=bool)

        cdr_cfg = regs[reg.CFG_CDR]
        agc_cfg = regs[reg.CFG_AGC]
        trans_min = (cdr_cfg >> 16) & 0xFF
        magnitude = agc_cfg & 0x3F
        target = (agc_cfg >> 8) & 0xFF
        mu_agc = (agc_cfg >> 16) & 7
        tolerance = (agc_cfg >> 20) & 0xF
        self.agc_comparisons = []  # (edge, count - AGC_TARGET) of every comparison in AGC
        agc_value = ((agc_cfg >> 24) & 0x3F) << 10
        frame = (0, 0, False, False)
        phi, integral, proportional = 0, 0, 0
        history = 1 + (15 + nsym - 1) // nsym  # first block whose detector inputs are all valid
        state = lane.AGC if self.agc_enabled else lane.CDR_COARSE
        acquisition = lane.Acquisition(regs[reg.CFG_ACQ], regs[reg.CFG_CENTRE])
        load = 0 if state == lane.CDR_COARSE else None
        agc_run = (0, 0)
        self.entry = 0 if state == lane.CDR_COARSE else None
        self.exit = None
        words_done = 0
        blocks_done = 0

        for edge in range(cycles):
            # ADC words of the next chunk, with the codes of cycle word - 1 - L_ext
            while words_done <= edge - lane.LAT_AGC + 1:
                last = words_done + CHUNK
                blocks = np.arange(words_done, last)
                used = blocks - 1 - lext
                codes = np.where(used >= 0, code[np.clip(used, 0, cycles - 1)], 0)
                gains = np.where(used >= 0, vga[np.clip(used, 0, cycles - 1)], (agc_cfg >> 24) & 0x3F)
                if np.any(used >= edge):
                    raise RuntimeError("chunk reaches a code not yet computed")
                new_words, first_instants = self.adc.sample(blocks, codes, gains)
                words[words_done:last] = new_words
                instants[words_done:last] = first_instants
                self.padded[16 + words_done * nsym:16 + last * nsym] = new_words.reshape(-1)
                words_done = last
            # blocks whose y needs words up to block + 1
            if blocks_done < words_done - 1:
                self._datapath(blocks_done, words_done - 1)
                blocks_done = words_done - 1

            cdr_run = ((state == lane.CDR_COARSE and acquisition.closed) or state == lane.FFE_SLICER
                       or self.manual)
            slew = acquisition.slew(regs[reg.CFG_CENTRE]) if state == lane.CDR_COARSE else 0
            kp, ki = cdr_cfg & 0xF, (cdr_cfg >> 4) & 0xF

            # CDR loop on block edge - 9
            block = edge - lane.LAT_LOOP
            opened = False
            z = 0
            if block >= history:
                z = int(self.z_pd[block])
                opened = cdr_run and int(self.trans[block]) >= trans_min
            previous_integral = integral
            slip = (True, int(self.slicer_errors[block]), int(self.z_pd[block])) if block >= history else (False, 0, 0)
            phi, integral, proportional, _, _ = lane.loop_filter(phi, integral, z, opened, cdr_run, kp, ki, load,
                                                                 slew)
            load = None

            # AGC on block edge - 8, over frames of lane.AGC_FRAME samples
            block = edge - lane.LAT_AGC
            updated = False
            difference = 0
            if block >= history and self.agc_enabled:
                blocks, count, inner, outer = frame
                blocks += 1
                count += int(np.count_nonzero(np.abs(words[block]) >= magnitude))
                frame = (blocks, count, inner or bool(self.inner[block]), outer or bool(self.outer[block]))
                if blocks * nsym >= lane.AGC_FRAME:
                    updated = True
                    difference = count - target
                    if state == lane.AGC or (frame[2] and frame[3]):
                        agc_value = lane.clamp(agc_value - (lane.sgn(count - target) << mu_agc), 0, lane.AGC_MAX)
                    frame = (0, 0, False, False)

            # sequencer, AGC and CDR_COARSE only
            if state == lane.AGC:
                if self.agc_exit and lane.agc_settled(agc_run, tolerance, target):
                    state = lane.CDR_COARSE
                    self.entry = edge + 1
                    acquisition.enter()
                    load = 0
                else:
                    agc_run = lane.agc_run_next(agc_run, updated, difference + target)
                    if updated:
                        self.agc_comparisons.append((edge, difference))
            elif state == lane.CDR_COARSE:
                action, value = acquisition.edge(regs[reg.CFG_ACQ], previous_integral, *slip, edge=edge,
                                                 centre_config=regs[reg.CFG_CENTRE])
                if action == lane.Acquisition.PASS:
                    state = lane.FFE_SLICER
                    self.exit = edge + 1
                elif action == lane.Acquisition.LOAD:
                    load = value
            elif state == lane.FFE_SLICER:
                burst_trace[edge] = acquisition.watch(*slip)

            code[edge] = (phi >> 10) & 127
            vga[edge] = agc_value >> 10
            integral_trace[edge] = integral
            state_trace[edge] = state

        self.code = code
        self.vga = vga
        self.integral = integral_trace
        self.state = state_trace
        self.measurements = acquisition.history
        self.centres = acquisition.centres
        self.burst = burst_trace
        # sampling phase against the symbol grid, as the testbench's phase_error of cycle c
        count = min(cycles, words_done)
        self.phase_error = instants[:count] - np.arange(count) * nsym
        return self


def lock_cycle(phase_error, first=0, band=0.2, window=2000):
    """First cycle from first on after which the phase error stays within band for window cycles."""
    values = np.asarray(phase_error)
    count = len(values) - window
    if count <= first:
        return -1
    windows = np.lib.stride_tricks.sliding_window_view(values[first:], window)
    spread = windows.max(axis=1) - windows.min(axis=1)
    good = np.nonzero(spread <= band)[0]
    return int(first + good[0]) if len(good) else -1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--nsym", type=int, default=128)
    parser.add_argument("--pulse", default="14db")
    parser.add_argument("--ppm", type=float, default=200.0)
    parser.add_argument("--phase", type=float, default=0.0, help="initial sampling phase, UI")
    parser.add_argument("--lext", type=int, default=6)
    parser.add_argument("--noise", type=float, default=0.01)
    parser.add_argument("--source", choices=("prbs", "random"), default="prbs")
    parser.add_argument("--sj-pp", type=float, default=0.0, help="sinusoidal jitter, UI peak to peak")
    parser.add_argument("--sj-freq", type=float, default=1e6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=12000)
    parser.add_argument("--no-agc", action="store_true", help="start in CDR_COARSE at the initial VGA code")
    args = parser.parse_args()
    loop = ClosedLoop(args.nsym, args.pulse, args.ppm, args.phase, args.lext, args.noise, args.source,
                      args.sj_pp, args.sj_freq, args.seed, args.cycles, agc=not args.no_agc).run()
    entry = loop.entry if loop.entry is not None else -1
    locked = lock_cycle(loop.phase_error, max(entry, 0))
    print("CDR_COARSE entry %d exit %s lock %s (%s after entry)" % (
        entry, loop.exit, locked, locked - entry if locked >= 0 and entry >= 0 else "-"))
    for measurement in loop.measurements:
        print("  " + " ".join("%s=%s" % item for item in measurement.items()))


if __name__ == "__main__":
    main()
