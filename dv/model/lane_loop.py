import argparse
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import closed_loop
from . import floating
from . import lane
from . import registers as reg

SETUP_EDGE = 8  # first APB write of the automatic setup


def setup_writes(nsym, fixed, presets, lext, overrides=None):
    """(address, data) writes of the testbench's automatic setup, in order."""
    regs = closed_loop.auto_registers(nsym, fixed, lext)
    cursor = int(fixed["main_cursor"])
    writes = [(address, regs[address]) for address in (
        reg.CFG_FFE, reg.CFG_CDR, reg.CFG_MU, reg.CFG_AGC, reg.CFG_LOS, reg.ERR_MAX, reg.CFG_LOCK, reg.CFG_ACQ,
        reg.CFG_CENTRE)]
    writes.append((reg.CFG_MON, reg.CONFIG[reg.CFG_MON][1] | 1 << 12 | 1))
    pin = reg.CONFIG[reg.CFG_PIN][1] & 0xFFFFFC00 | presets[cursor - 1] & 0x3FF
    writes.append((reg.CFG_PIN, pin))
    for address, value in (overrides or {}).items():
        writes.append((address, value))
    writes.append((reg.CTRL, reg.CTRL_SHADOW_EDIT))
    writes += [(reg.SHADOW0 + 4 * k, presets[k] & 0xFFFFFFFF) for k in range(reg.NCOEF)]
    writes.append((reg.CTRL, 0))
    writes.append((reg.IRQ_ENABLE, 0x1FF))
    writes.append((reg.TIMEOUT2, reg.CONFIG[reg.TIMEOUT2][1] & 0xFFFF | 0x00080000))
    writes.append((reg.CTRL, reg.CTRL_ENABLE | reg.CTRL_PIN_EN))
    return writes


class Outputs(dict):
    """Per-cycle outputs, each created on first use with the run's length."""

    def __init__(self, edges):
        super().__init__()
        self.edges = edges

    def __missing__(self, name):
        self[name] = np.zeros(self.edges, dtype=np.int64)
        return self[name]


class LaneLoop(lane.Lane):
    """The bit-true lane closed over the channel, phase interpolator, VGA and ADC models.

    ADC word w is sampled with the phase and VGA codes of cycle w - 1 - L_ext, so the
    datapath runs one block behind the loops instead of a chunk ahead."""

    def __init__(self, nsym=128, pulse="14db", ppm=0.0, phase=0.0, lext=6, noise=0.01, sj_pp=0.0,
                 sj_freq=1e6, seed=1, cycles=30000, preset_shape=None, alpha=16, overrides=None,
                 events=None):
        super().__init__(nsym)
        self.cycles = cycles
        self.lext = lext
        self.fixed = closed_loop.read_fixed(pulse)
        self.presets = closed_loop.auto_presets(self.fixed, preset_shape or pulse, alpha)
        pulse_response = floating.read_pulse(os.path.join(closed_loop.CASES, "pulse_%s.txt" % pulse))
        count = int(cycles * nsym * (1 + abs(ppm) * 1e-6)) + 64 * nsym
        self.channel = closed_loop.Channel(pulse_response, count, "prbs", noise, seed)
        rng = np.random.default_rng(seed * 7919 + 11)
        self.adc = closed_loop.Adc(self.channel, nsym, ppm, self.channel.span + phase, self.fixed["gain"],
                                   sj_pp, sj_freq, 2 * np.pi * rng.random())
        self.writes = setup_writes(nsym, self.fixed, self.presets, lext, overrides)
        # (edge, callable) run before the edge, for disturbances such as loss of signal
        self.disturbances = sorted(events or [], key=lambda item: item[0])

    # ADC WORDS ON DEMAND

    def _magnitude_count(self, magnitude):
        counts = self.magnitude_counts.get(magnitude)
        if counts is None:
            counts = np.zeros(self.edges, dtype=np.int64)
            done = self.generated
            counts[:done] = np.count_nonzero(np.abs(self.samples[:done]) >= magnitude, axis=1)
            self.magnitude_counts[magnitude] = counts
        return counts

    def _generate(self, last):
        """ADC words up to last, each with the codes of its cycle - 1 - L_ext."""
        first = self.generated
        if last < first:
            return
        words = np.arange(first, last + 1)
        used = words - 1 - self.lext
        phase = self.out["phase"] >> 10
        agc = self.out["agc"] >> 10
        codes = np.where(used >= 0, phase[np.clip(used, 0, None)], 0)
        initial = (reg.CONFIG[reg.CFG_AGC][1] >> 24) & 0x3F
        gains = np.where(used >= 0, agc[np.clip(used, 0, None)], initial)
        values, instants = self.adc.sample(words, codes, gains)
        nsym = self.nsym
        self.samples[first:last + 1] = values
        self.padded[16 + first * nsym:16 + (last + 1) * nsym] = values.reshape(-1)
        self.instants[first:last + 1] = instants
        for magnitude, counts in self.magnitude_counts.items():
            counts[first:last + 1] = np.count_nonzero(np.abs(values) >= magnitude, axis=1)
        self.generated = last + 1

    # RUN

    def run(self):
        edges, nsym = self.cycles, self.nsym
        rst_n = np.ones(edges, dtype=bool)
        rst_n[:3] = False
        transfers = [lane.Transfer(SETUP_EDGE + 2 * i, True, address, data)
                     for i, (address, data) in enumerate(self.writes)]
        self.enabled = transfers[-1].edge
        stim = lane.Stimulus(nsym, rst_n, np.ones(edges, dtype=bool), np.zeros((edges, nsym)), transfers)
        self._prepass(stim)
        self.magnitude_counts = {}
        self.generated = 0
        self.instants = np.zeros(edges)
        self._allocate()
        self.cursor_at = np.full(edges + 64, 3, dtype=np.int64)
        self.unit_at = np.full(edges + 64, 32, dtype=np.int64)
        self.decimation_at = np.full(edges + 64, 8, dtype=np.int64)
        self.source_at = np.zeros(edges + 64, dtype=np.int64)
        self.pin_at = np.zeros(edges, dtype=np.int64)
        self.pin_ok_at = np.zeros(edges, dtype=bool)
        self.pin_target_at = np.zeros(edges, dtype=np.int64)
        self.pin_cfg_at = np.zeros(edges, dtype=np.int64)
        self.agc_cfg_at = np.zeros(edges, dtype=np.int64)
        self.los_cfg_at = np.zeros(edges, dtype=np.int64)
        self.lock_cfg_at = np.zeros(edges, dtype=np.int64)
        self.mon_cfg_at = np.zeros(edges, dtype=np.int64)
        self.bank_at = np.zeros((edges, reg.NCOEF), dtype=np.int64)
        self.out = Outputs(edges)
        self.proportional = np.zeros(edges, dtype=np.int64)
        self.burst_at = np.zeros(edges, dtype=bool)
        self.window_trace = []
        self.transfers = stim.transfers
        self.deposits = {}
        self.by_edge = {}
        self.by_sample = {}
        for transfer in stim.transfers:
            self.by_edge.setdefault(transfer.edge, []).append(transfer)
            self.by_sample.setdefault(transfer.edge + lane.readings.APB_SAMPLE, []).append(transfer)
        self.phi = 0
        self.sweeps = []
        self._reset_csr()
        self._reset_datapath(False)
        self.stepped = -1
        events = list(self.disturbances)

        while self.stepped < edges - 1:
            edge = self.stepped + 1
            while events and events[0][0] <= edge:
                events.pop(0)[1](self)
            # words up to edge + L_ext have their codes, and block b needs word b + 1
            self._generate(min(edges - 1, edge + self.lext))
            first = self.computed
            count = min(self.generated - 1, edges) - first
            if count > 0:
                self._compute(first, count, self._predict(first, count))
            if edge > self.computed + lane.LAT_Y:
                raise RuntimeError("edge %d ahead of the datapath at %d" % (edge, self.computed))
            self._step(edge)
            self.proportional[edge] = self.last_step
            self.stepped = edge
            if edge < self.computed and (not np.array_equal(self.bank_used[edge], self.bank_at[edge])
                                         or self.cursor_used[edge] != self.cursor_at[edge]):
                self._invalidate(edge)
        return self

    def _sequence(self, edge, control, command, proportional, errors, agc_updated, agc_count, agc_reopen,
                  integral):
        before = (self.state, self.window_count, self.window_errors, self.window_variance, self.window_net,
                  self.window_burst, self.window_quiet)
        irq = super()._sequence(edge, control, command, proportional, errors, agc_updated, agc_count, agc_reopen,
                                integral)
        state, count, err, variance, net, burst, quiet = before
        if lane.FFE_SLICER <= state <= lane.TRACK:
            self.burst_at[edge] = self.acquisition.slip.burst
            ended = count >= self._window_length(state) - 1
            if ended or self.state != state:
                self.window_trace.append(dict(edge=edge, state=state, errors=err, variance=variance, net=net,
                                              burst=burst, quiet=quiet,
                                              passed=self.window_pass if not ended else None,
                                              left=self.state != state))
        return irq

    # RESULTS

    def phase_error(self):
        """Sampling phase of slice 0 against the symbol grid, UI, per ADC word."""
        return self.instants - np.arange(self.edges) * self.nsym

    def symbol_errors(self, first, last):
        """MLSE decisions of blocks first .. last - 1 against the sent symbols, at the best delay:
        (errors per block, delay)."""
        nsym = self.nsym
        decided = 2 * self.mlse[first:last].astype(np.int64) - 3
        grid = np.arange(first, last)[:, None] * nsym + np.arange(nsym)[None, :]
        probe = slice(0, min(64, last - first))
        centre = int(np.round(np.median(self.instants[first:last] - np.arange(first, last) * nsym)))
        best = None
        for shift in range(centre - 48, centre + 48):
            index = np.clip(grid[probe] + shift, 0, len(self.channel.levels) - 1)
            wrong = np.count_nonzero(decided[probe] != self.channel.levels[index])
            if best is None or wrong < best[0]:
                best = (wrong, shift)
        index = (np.arange(first, last)[:, None] * nsym + np.arange(nsym)[None, :]) + best[1]
        index = np.clip(index, 0, len(self.channel.levels) - 1)
        return np.count_nonzero(decided != self.channel.levels[index], axis=1), best[1]


STATE_NAMES = ["IDLE", "SIGNAL_DETECT", "AGC", "CDR_COARSE", "FFE_SLICER", "MLSE", "TRACK", "LOS_HOLD"]


def transitions(states):
    """(edge, state) at every change of the state."""
    changes = np.nonzero(np.diff(states))[0] + 1
    return [(int(e), STATE_NAMES[int(states[e])]) for e in changes]


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run the bit-true lane closed over the device models.")
    parser.add_argument("--nsym", type=int, default=128)
    parser.add_argument("--pulse", default="14db")
    parser.add_argument("--preset-shape", default=None)
    parser.add_argument("--ppm", type=float, default=200.0)
    parser.add_argument("--phase", type=float, default=0.0)
    parser.add_argument("--lext", type=int, default=6)
    parser.add_argument("--noise", type=float, default=0.01)
    parser.add_argument("--sj-pp", type=float, default=0.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--reg", action="append", default=[], help="ADDRESS=VALUE in hex, written after setup")
    parser.add_argument("--windows", action="store_true", help="print every lock window")
    args = parser.parse_args(argv)
    overrides = {}
    for item in args.reg:
        address, value = item.split("=")
        overrides[int(address, 16)] = int(value, 16)
    loop = LaneLoop(args.nsym, args.pulse, args.ppm, args.phase, args.lext, args.noise, args.sj_pp,
                    seed=args.seed, cycles=args.cycles, preset_shape=args.preset_shape, overrides=overrides)
    loop.run()
    print("enabled at %d" % loop.enabled)
    for edge, name in transitions(loop.out["state"]):
        print("  %6d %s" % (edge, name))
    for measurement in loop.acquisition.history:
        print("  measure " + " ".join("%s=%s" % item for item in measurement.items()))
    if args.windows:
        for w in loop.window_trace:
            print("  window %(edge)6d state %(state)d errors %(errors)5d variance %(variance)8d net %(net)7d "
                  "burst %(burst)d quiet %(quiet)5d left %(left)d" % w)
    track = np.nonzero(loop.out["state"] == lane.TRACK)[0]
    if len(track):
        first = int(track[0])
        errors, delay = loop.symbol_errors(first - 25, min(loop.edges - 30, first + 3000) - 25)
        bad = np.nonzero(errors)[0]
        print("TRACK from %d: %d symbol errors in %d blocks after lock (delay %d)%s" % (
            first, int(errors.sum()), len(errors), delay,
            ", blocks " + " ".join(str(first - 25 + int(b)) for b in bad[:10]) if len(bad) else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
