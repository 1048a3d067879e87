#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "model"))
import floating  # noqa: E402

BAUD = 53.125e9
NYQUIST = BAUD / 2
POINTS_PER_UI = 128
FS = BAUD * POINTS_PER_UI
FFT_UI = 512
PRE_UI = 8
POST_UI = 32
TAPER_UI = 8

# channels: loss at Nyquist, skin share of it, echo gain and delay, then the
# ADC gain, target unit U and alpha (1/64) of the fixed coefficient set
CHANNELS = [
    dict(name="08db", loss_db=8.0, skin=0.4, echo=0.0, echo_ui=0.0, gain=12.0, unit=32, alpha=0),
    dict(name="14db", loss_db=14.0, skin=0.4, echo=0.05, echo_ui=6.0, gain=10.0, unit=32, alpha=16),
    dict(name="20db", loss_db=20.0, skin=0.4, echo=0.04, echo_ui=10.5, gain=8.0, unit=24, alpha=32),
]
# sharp pulses: Gaussian cursors of width sigma (UI) at whole UIs from the main cursor
GAUSSIAN_CURSORS = (-1, 0, 1, 2)
GAUSSIANS = [
    dict(name="gauss45", sigma=0.45, weights=(0.05, 1.0, 0.2, 0.04), gain=16.0, unit=32, alpha=16),
    dict(name="gauss50", sigma=0.5, weights=(0.08, 1.0, 0.25, 0.06), gain=16.0, unit=32, alpha=16),
]
MAIN_CURSOR = 3
TAPS = 16
QUANT_NOISE = 1.0 / 12.0
AGC_MAG = 32
RX_ORDER = 4
RX_CUTOFF = 0.75 * BAUD
ECHO_SECTION = 0.3
BULK_DELAY_UI = 16
PIN_NOISE = 0.01


def channel_response(freq, loss_db, skin):
    # Loss grows with sqrt(f) and f. The phase is the minimum phase of the
    # log-magnitude, taken with a Hilbert transform over the whole FFT grid,
    # so the impulse response is causal.
    ratio = np.abs(freq) / NYQUIST
    loss = loss_db * (skin * np.sqrt(ratio) + (1.0 - skin) * ratio)
    log_magnitude = -loss / 20.0 * np.log(10.0)
    phase = -np.imag(signal.hilbert(log_magnitude))
    return np.exp(log_magnitude + 1j * phase)


def pulse(loss_db, skin, echo, echo_ui):
    points = FFT_UI * POINTS_PER_UI
    freq = np.fft.fftfreq(points, 1.0 / FS)

    # line and reflection
    line = channel_response(freq, loss_db, skin)
    if echo > 0.0:
        section = channel_response(freq, loss_db * ECHO_SECTION, skin)
        line = line * (1.0 + echo * section * np.exp(-2j * np.pi * freq * echo_ui / BAUD))

    # receive anti-alias filter
    b, a = signal.bessel(RX_ORDER, 2 * np.pi * RX_CUTOFF, analog=True, norm="mag")
    _, rx = signal.freqs(b, a, worN=2 * np.pi * freq)

    # bulk delay keeps the response clear of the FFT wrap
    delay = np.exp(-2j * np.pi * freq * BULK_DELAY_UI / BAUD)
    impulse = np.real(np.fft.ifft(line * rx * delay))

    # 1 UI transmit pulse
    response = signal.lfilter(np.ones(POINTS_PER_UI) / POINTS_PER_UI, [1.0], impulse)

    peak = int(np.argmax(response))
    start = peak - PRE_UI * POINTS_PER_UI
    stop = peak + POST_UI * POINTS_PER_UI
    if start < 0 or stop > points:
        raise SystemExit("pulse window falls outside the FFT grid")
    cut = response[start:stop] / response[peak]
    if np.max(np.abs(cut[:POINTS_PER_UI])) > 1e-3 or np.max(np.abs(cut[-POINTS_PER_UI:])) > 2e-2:
        raise SystemExit("pulse window too short")

    # Taper the last UIs to zero, so the cut leaves no step in the waveform.
    taper = TAPER_UI * POINTS_PER_UI
    cut[-taper:] *= 0.5 * (1.0 + np.cos(np.pi * np.arange(1, taper + 1) / taper))
    return cut


def gaussian_pulse(sigma, weights):
    # The main cursor sits at the peak index with weight 1, so the gain is the
    # ADC step per level unit. The true maximum lies a little after it.
    time = np.arange(-PRE_UI * POINTS_PER_UI, POST_UI * POINTS_PER_UI) / POINTS_PER_UI
    response = np.zeros(len(time))
    for position, weight in zip(GAUSSIAN_CURSORS, weights):
        response += weight * np.exp(-0.5 * ((time - position) / sigma) ** 2)
    return response


def cursors(response, phase):
    # pulse samples at whole UIs from the peak, shifted by phase (UI)
    position = PRE_UI * POINTS_PER_UI + phase * POINTS_PER_UI + POINTS_PER_UI * np.arange(-PRE_UI, POST_UI)
    index = np.floor(position).astype(int)
    fraction = position - index
    inside = (index >= 0) & (index < len(response) - 1)
    values = np.zeros(len(position))
    values[inside] = response[index[inside]] + fraction[inside] * (response[index[inside] + 1] - response[index[inside]])
    return values


def tap_matrix(samples, gain):
    # row j: how x(k + m - j) carries a(k - d), with the main symbol at d = PRE_UI
    columns = len(samples) + TAPS
    matrix = np.zeros((TAPS, columns))
    for j in range(TAPS):
        for lag, value in enumerate(samples):
            d = lag + j - MAIN_CURSOR
            if 0 <= d < columns:
                matrix[j, d] += gain * value
    return matrix


def fixed_taps(response, gain, unit, alpha):
    # least-squares taps for the target U·(a(k) + alpha·a(k-1)) at the peak
    matrix = tap_matrix(cursors(response, 0.0), gain)
    target = np.zeros(matrix.shape[1])
    target[PRE_UI] = unit
    target[PRE_UI + 1] = unit * alpha / 64.0
    weights = np.linalg.solve(5.0 * matrix @ matrix.T + QUANT_NOISE * np.eye(TAPS), 5.0 * matrix @ target)
    taps = np.round(weights * 128.0).astype(int)
    if np.max(np.abs(taps)) > 511:
        raise SystemExit("fixed taps do not fit 10 bits")

    # The MM detector must push back towards the peak from either side.
    for phase, sign in ((-0.05, 1.0), (0.05, -1.0)):
        shape = taps / 128.0 @ tap_matrix(cursors(response, phase), gain)
        error = (shape[PRE_UI + 1] - unit * alpha / 64.0) - shape[PRE_UI - 1]
        if error * sign <= 0.0:
            raise SystemExit("MM detector does not lock at the peak")
    return taps


def agc_target(response, gain):
    # samples per block at or above AGC_MAG with random symbols at this gain
    symbols = np.random.default_rng(1).choice([-3.0, -1.0, 1.0, 3.0], 100000)
    received = np.convolve(symbols, cursors(response, 0.0))[POST_UI:-POST_UI]
    return int(round(128 * np.mean(np.abs(gain * received) >= AGC_MAG)))


def optimum_pin_target(response, gain, unit):
    # c_(m-1) of the float MMSE equalizer at its best phase, in tap units at
    # this gain, for CFG_PIN as firmware would program it
    noise = PIN_NOISE ** 2 + QUANT_NOISE / (gain * gain)
    _, best = floating.phase_sweep(response, noise, MAIN_CURSOR)
    equalizer = floating.mmse_from_pulse(response, best, noise, MAIN_CURSOR, unit=unit)
    return int(round(equalizer.taps[MAIN_CURSOR - 1] * 128.0 / gain))


def write_fixed(path, channel, response):
    taps = fixed_taps(response, channel["gain"], channel["unit"], channel["alpha"])
    unit = channel["unit"]
    values = list(taps) + [-2 * unit, 0, 2 * unit, channel["alpha"]] + [unit * (2 * i - 3) for i in range(4)]
    with open(path, "w") as handle:
        handle.write(
            f"# generated by dv/tests/gen_pulses.py: fixed coefficients for pulse_{channel['name']}.txt"
            f" at the peak, main_cursor={MAIN_CURSOR} unit={unit} alpha={channel['alpha']}\n"
        )
        handle.write(f"gain 0 {channel['gain']:g}\n")
        handle.write(f"main_cursor 0 {MAIN_CURSOR}\n")
        handle.write(f"target_u 0 {unit}\n")
        handle.write(f"agc_mag 0 {AGC_MAG}\n")
        handle.write(f"agc_target 0 {agc_target(response, channel['gain'])}\n")
        for index, value in enumerate(values):
            handle.write(f"coef {index} {value}\n")
        handle.write(f"pin_target 0 {optimum_pin_target(response, channel['gain'], unit)}\n")


def write_pulse(path, header, response):
    with open(path, "w") as handle:
        handle.write(header + "\n")
        for value in response:
            handle.write(f"{value:.9e}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases"))
    args = parser.parse_args()

    for channel in CHANNELS:
        response = pulse(channel["loss_db"], channel["skin"], channel["echo"], channel["echo_ui"])
        header = (
            "# generated by dv/tests/gen_pulses.py:"
            f" baud={BAUD:.6g} points_per_ui={POINTS_PER_UI}"
            f" loss_db_at_nyquist={channel['loss_db']:g} skin_share={channel['skin']:g}"
            f" echo={channel['echo']:g} echo_ui={channel['echo_ui']:g} echo_section={ECHO_SECTION:g}"
            f" rx=bessel{RX_ORDER}@{RX_CUTOFF / 1e9:g}GHz tx=rect1ui"
            f" pre_ui={PRE_UI} post_ui={POST_UI} peak_index={PRE_UI * POINTS_PER_UI}"
        )
        write_pulse(os.path.join(args.out, f"pulse_{channel['name']}.txt"), header, response)
        write_fixed(os.path.join(args.out, f"fixed_{channel['name']}.txt"), channel, response)

    for channel in GAUSSIANS:
        response = gaussian_pulse(channel["sigma"], channel["weights"])
        header = (
            "# generated by dv/tests/gen_pulses.py:"
            f" points_per_ui={POINTS_PER_UI} gaussian sigma_ui={channel['sigma']:g}"
            f" cursors_ui={','.join(str(c) for c in GAUSSIAN_CURSORS)}"
            f" weights={','.join(f'{w:g}' for w in channel['weights'])}"
            f" pre_ui={PRE_UI} post_ui={POST_UI} main_cursor_index={PRE_UI * POINTS_PER_UI}"
        )
        write_pulse(os.path.join(args.out, f"pulse_{channel['name']}.txt"), header, response)
        write_fixed(os.path.join(args.out, f"fixed_{channel['name']}.txt"), channel, response)


if __name__ == "__main__":
    main()
