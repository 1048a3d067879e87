import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import datapath as dp  # noqa: E402
from model import lane  # noqa: E402
from model import registers as reg  # noqa: E402

# VECTOR FORMAT
# Two files per unit in the output folder, <unit>_in.vec and <unit>_out.vec,
# one line per cycle, fields separated by single spaces. Every field is hex
# without a prefix, padded to the width of its port, and signed values are
# written as their two's complement bit pattern at that width. Multi-symbol
# fields keep the port packing (symbol i in the i-th field from bit 0 up).
#
# Line c of _in.vec holds the values on the input ports in cycle c, so the
# bench drives them just after edge c and the unit samples them at edge c + 1.
# rst_n low or soft_rst high in cycle c resets the unit at edge c + 1. Line c
# of _out.vec holds the outputs in cycle c, as registered at edge c. The bench
# compares a data field only where the valid field before it in the line is 1,
# and every other field in every cycle. Field order per line:
#
#   ffe_in.vec    cycle rst_n soft_rst adc_valid adc_data adp_bank seq_main_cursor
#   ffe_out.vec   cycle cap_valid cap_data ffe_y_valid ffe_y ffe_sat_count
#                 slc_valid slc_d slc_u slc_d_last slc_u_last
#   mlse_in.vec   cycle rst_n soft_rst ffe_y_valid ffe_y adp_bank
#   mlse_out.vec  cycle mlse_valid mlse_d mlse_bits bm_valid mlse_bm_sat_count
#   cdr_in.vec    cycle rst_n soft_rst slc_valid slc_d slc_u slc_d_last slc_u_last adp_bank adp_pin_ok
#                 seq_main_cursor csr_cdr_cfg csr_pin_cfg seq_cdr_run seq_cdr_integrate seq_gain_track
#                 seq_int_load seq_int_value
#   cdr_out.vec   cycle pi_code cdr_phase cdr_int cdr_z_valid cdr_z cdr_trans cdr_step
#                 cdr_clamp_event cdr_bound_event
#
# In ffe_out.vec, ffe_sat_count belongs to ffe_y_valid and slc_d_last and
# slc_u_last to slc_valid. In mlse_out.vec, mlse_bits belongs to mlse_valid
# and bm_valid marks the cycles whose mlse_bm_sat_count is of a valid y-block.
# In cdr_out.vec cdr_z and cdr_trans belong to cdr_z_valid. Every file starts
# at cycle 0.


def field(value, width):
    return format(int(value) & ((1 << width) - 1), "0%dx" % (-(-width // 4)))


def packed(values, width):
    total = 0
    for index, value in enumerate(values):
        total |= (int(value) & ((1 << width) - 1)) << (width * index)
    return field(total, width * len(values))


def write_lines(path, rows):
    with open(path, "w") as handle:
        for row in rows:
            handle.write(" ".join(row) + "\n")


def delayed(values, latency, cycles):
    out = np.zeros((cycles,) + values.shape[1:], dtype=np.int64)
    out[latency:] = values[:cycles - latency]
    return out


def reset_edges(rst_n, soft):
    # edge e resets when rst_n is low or soft_rst high in cycle e - 1
    return np.concatenate([[True], ~rst_n[:-1] | soft[:-1]])


def random_banks(rng, cycles, hold):
    """Per-cycle banks that change every hold cycles, with sensible fields."""
    banks = np.zeros((cycles, reg.NCOEF), dtype=np.int64)
    current = None
    for cycle in range(cycles):
        if current is None or rng.random() < 1.0 / hold:
            unit = int(rng.integers(20, 41))
            taps = rng.integers(-40, 41, 16)
            taps[3] = rng.integers(110, 200)
            levels = np.array([-3, -1, 1, 3]) * unit + rng.integers(-4, 5, 4)
            thresholds = np.array([-2, 0, 2]) * unit + rng.integers(-4, 5, 3)
            alpha = int(rng.integers(0, 49))
            current = np.concatenate([taps << 6, (thresholds << 7) + rng.integers(0, 128, 3), [alpha << 10],
                                      (levels << 7) + rng.integers(0, 128, 4)])
            current[:16] += rng.integers(0, 64, 16)
        banks[cycle] = current
    return banks


def bank_hex(bank):
    return packed([int(v) & 0xFFFF for v in bank], 16)


def random_resets(rng, cycles):
    rst_n = np.ones(cycles, dtype=bool)
    rst_n[:3] = False
    soft = np.zeros(cycles, dtype=bool)
    if cycles > 400:
        start = int(rng.integers(cycles // 3, cycles // 2))
        soft[start:start + int(rng.integers(1, 6))] = True
    return rst_n, soft


def random_valid(rng, cycles, gaps):
    valid = np.ones(cycles, dtype=bool)
    for _ in range(gaps):
        start = int(rng.integers(0, cycles))
        valid[start:start + int(rng.integers(1, 4))] = False
    return valid


# FFE AND SLICER

def ffe_vectors(nsym, cycles, seed, folder):
    rng = np.random.default_rng(seed)
    rst_n, soft = random_resets(rng, cycles)
    adc_valid = random_valid(rng, cycles, max(1, cycles // 200))
    adc = rng.integers(-64, 64, (cycles, nsym))
    adc[rng.random(cycles) < 0.05] = 63
    banks = random_banks(rng, cycles, 40)
    cursor = int(rng.integers(2, min(5, nsym) + 1))

    # the word present in cycle c is captured at edge c + 1
    model = datapath_model(nsym, reset_edges(rst_n, soft), delayed(adc_valid.astype(np.int64), 1, cycles) > 0,
                           delayed(adc, 1, cycles), banks, cursor)
    rows_in = [[field(c, 32), field(rst_n[c], 1), field(soft[c], 1), field(adc_valid[c], 1), packed(adc[c], 7),
                bank_hex(banks[c]), field(cursor, 3)] for c in range(cycles)]
    y_valid = delayed(model.y_valid.astype(np.int64), lane.LAT_Y, cycles)
    y = delayed(model.y, lane.LAT_Y, cycles)
    saturated = delayed(model.y_saturated, lane.LAT_Y, cycles)
    slc_valid = delayed(model.slicer_valid.astype(np.int64), lane.LAT_SLICER, cycles)
    decisions = delayed(model.decisions, lane.LAT_SLICER, cycles)
    u = delayed(model.u, lane.LAT_SLICER, cycles)
    carry = delayed(model.carry_into, lane.LAT_SLICER, cycles)
    rows_out = [[field(c, 32), field(model.captured[c], 1), packed(model.samples[c], 7), field(y_valid[c], 1),
                 packed(y[c], 9), field(saturated[c], 8), field(slc_valid[c], 1), packed(decisions[c], 2),
                 packed(u[c], 10), field(carry[c, 0], 2), field(carry[c, 1], 10)] for c in range(cycles)]
    write_lines(os.path.join(folder, "ffe_in.vec"), rows_in)
    write_lines(os.path.join(folder, "ffe_out.vec"), rows_out)


def datapath_model(nsym, reset, adc_valid, adc, banks, cursor):
    """The lane's datapath on given per-cycle banks, without the loops."""
    model = lane.Lane(nsym)
    model.prepare(reset, adc_valid, adc)
    model._allocate()
    model.cursor_at = np.full(len(reset) + 64, min(cursor, model.cursor_max), dtype=np.int64)
    model.stepped = len(reset)  # every cycle's cursor is known
    model._compute(0, len(reset), banks)
    carry = np.zeros((len(reset), 2), dtype=np.int64)
    carry[1:] = np.where(model.y_valid[:-1, None], model.carry[:-1], 0)
    model.carry_into = carry
    return model


# MLSE

def mlse_vectors(nsym, cycles, seed, folder):
    rng = np.random.default_rng(seed)
    rst_n, soft = random_resets(rng, cycles)
    banks = random_banks(rng, cycles, 60)
    y_valid_in = random_valid(rng, cycles, max(1, cycles // 150))

    # y-block b enters in cycle b + 5 from a 1 + alpha D channel on the bank of block b
    symbols = rng.integers(0, 4, (cycles, nsym))
    flat = symbols.reshape(-1)
    previous = np.concatenate([[0], flat[:-1]]).reshape(cycles, nsym)
    levels = banks[:, 20:24] >> 7
    alpha = banks[:, 19] >> 10
    alpha_level = dp.alpha_terms(alpha, levels)
    ideal = np.take_along_axis(levels, symbols, axis=1) + np.take_along_axis(alpha_level, previous, axis=1)
    noise = rng.normal(0, 1, (cycles, nsym)) * rng.choice([2.0, 8.0, 16.0, 40.0], (cycles, 1))
    y = np.clip(np.round(ideal + noise), -256, 255).astype(np.int64)

    rows_in = []
    y_in = delayed(y, lane.LAT_Y, cycles)
    valid_in = delayed(y_valid_in.astype(np.int64), lane.LAT_Y, cycles)
    for c in range(cycles):
        rows_in.append([field(c, 32), field(rst_n[c], 1), field(soft[c], 1), field(valid_in[c], 1),
                        packed(y_in[c], 9), bank_hex(banks[c])])

    # y-block b is sampled at edge b + 6, and any later reset before its use drops it
    model = lane.Lane(nsym)
    last_reset = np.maximum.accumulate(np.where(reset_edges(rst_n, soft), np.arange(cycles), -1))
    blocks = np.arange(cycles)
    w = model.lead_blocks
    mlse_valid = np.zeros(cycles, dtype=bool)
    for b in range(w, cycles - w - lane.LAT_BITS):
        mlse_valid[b] = (y_valid_in[b - w:b + w + 1].all()
                         and last_reset[b + lane.LAT_BITS] < b - w + lane.LAT_Y + 1)
    bm_valid = y_valid_in & (last_reset[np.minimum(blocks + lane.LAT_BM, cycles - 1)] < blocks + lane.LAT_Y + 1)

    model.edges = cycles
    model._allocate()
    model.y[:] = y
    model.bank_used[:] = banks
    model.computed = cycles
    model._mlse(0, cycles - w)
    rows_out = []
    d = delayed(model.mlse, lane.LAT_BITS, cycles)
    bits = dp.gray_bits(d)
    valid_out = delayed(mlse_valid.astype(np.int64), lane.LAT_BITS, cycles)
    sat = delayed(model.bm_saturated, lane.LAT_BM, cycles)
    sat_valid = delayed(bm_valid.astype(np.int64), lane.LAT_BM, cycles)
    for c in range(cycles):
        rows_out.append([field(c, 32), field(valid_out[c], 1), packed(d[c], 2), packed(bits[c], 1),
                         field(sat_valid[c], 1), field(sat[c], 8)])
    write_lines(os.path.join(folder, "mlse_in.vec"), rows_in)
    write_lines(os.path.join(folder, "mlse_out.vec"), rows_out)


# CDR LOOP

def cdr_vectors(nsym, cycles, seed, folder):
    rng = np.random.default_rng(seed)
    rst_n, soft = random_resets(rng, cycles)

    # slicer blocks with runs of one level, present in cycle b + 7
    d = rng.integers(0, 4, (cycles, nsym))
    runs = rng.random(cycles) < 0.1
    d[runs] = rng.integers(0, 4, (int(runs.sum()), 1))
    u = np.clip(2 * d - 3, -3, 3) * 30 + rng.integers(-40, 41, (cycles, nsym))
    u[rng.random(cycles) < 0.02] = rng.choice([-448, 447])
    slc_valid = random_valid(rng, cycles, max(1, cycles // 100))
    d_last = np.concatenate([[0], d[:-1, -1]])
    u_last = np.concatenate([[0], u[:-1, -1]])
    d_last[rng.random(cycles) < 0.05] = 0

    # controls, changed in segments
    banks = random_banks(rng, cycles, 30)
    pin_ok = rng.random(cycles) < 0.7
    cursor = np.zeros(cycles, dtype=np.int64)
    cdr_cfg = np.zeros(cycles, dtype=np.int64)
    pin_cfg = np.zeros(cycles, dtype=np.int64)
    run = np.zeros(cycles, dtype=bool)
    integrate = np.zeros(cycles, dtype=bool)
    track = np.zeros(cycles, dtype=bool)
    load = rng.random(cycles) < 0.01
    load_value = rng.integers(-1835008, 1835009, cycles)
    segment = None
    for c in range(cycles):
        if segment is None or rng.random() < 0.01:
            segment = (int(rng.integers(2, min(5, nsym) + 1)),
                       int(rng.integers(0, 8)) | int(rng.integers(0, 14)) << 4 | int(rng.integers(0, 8)) << 8
                       | int(rng.integers(0, 14)) << 12 | int(rng.integers(0, nsym // 2 + 1)) << 16,
                       int(rng.integers(-30, 31)) & 0x3FF | int(rng.integers(0, 8)) << 16 | int(rng.integers(0, 4)) << 24,
                       rng.random() < 0.85, rng.random() < 0.7, rng.random() < 0.5)
        cursor[c], cdr_cfg[c], pin_cfg[c], run[c], integrate[c], track[c] = segment

    rows_in = []
    for c in range(cycles):
        rows_in.append([field(c, 32), field(rst_n[c], 1), field(soft[c], 1), field(slc_valid[c], 1),
                        packed(d[c], 2), packed(u[c], 10), field(d_last[c], 2), field(u_last[c], 10),
                        bank_hex(banks[c]), field(pin_ok[c], 1), field(cursor[c], 3), field(cdr_cfg[c], 24),
                        field(pin_cfg[c], 27), field(run[c], 1), field(integrate[c], 1), field(track[c], 1),
                        field(load[c], 1), field(load_value[c], 22)])

    # per-cycle model: z of the slicer block present in cycle c is registered
    # at edge c + 1, and the loop filter at edge c + 1 uses the z of cycle c
    reset = reset_edges(rst_n, soft)
    hard = np.concatenate([[True], ~rst_n[:-1]])
    phi = integral = step = 0
    z_valid = z = trans = 0
    clamped = bounded = False
    rows_out = []
    for c in range(cycles):
        if reset[c]:
            phi = 0 if hard[c] else phi & ~1023
            integral = step = 0
            z_valid = z = trans = 0
            clamped = bounded = False
        else:
            # loop filter on the z of cycle c - 1 with the controls of cycle c - 1
            p = c - 1
            kp = (cdr_cfg[p] >> (8 if track[p] else 0)) & 0xF
            ki = (cdr_cfg[p] >> (12 if track[p] else 4)) & 0xF
            opened = bool(run[p]) and bool(z_valid) and trans >= (cdr_cfg[p] >> 16) & 0xFF
            phi, integral, step, clamped, bounded = lane.loop_filter(
                phi, integral, z, opened, bool(integrate[p]), kp, ki, int(load_value[p]) if load[p] else None)

            # phase detector on the slicer block of cycle c - 1, bank and pin of block b = c - 8
            block = p - lane.LAT_SLICER
            z_pd, count = dp.phase_detector(d[p][None, :], u[p][None, :], int(d_last[p]), int(u_last[p]))
            z = int(z_pd[0])
            trans = int(count[0])
            z_valid = int(slc_valid[p])
            if block >= 0 and pin_ok[block]:
                tap = int(banks[block, cursor[p] - 1]) >> 6
                error = tap - reg.sign_extend(int(pin_cfg[p]) & 0x3FF, 10)
                if abs(error) > (pin_cfg[p] >> 16) & 0xFF:
                    z += trans * (error << ((pin_cfg[p] >> 24) & 7))
        rows_out.append([field(c, 32), field(phi >> 10, 7), field(phi, 17), field(integral, 22), field(z_valid, 1),
                         field(z, 27), field(trans, 8), field(step, 27), field(clamped, 1), field(bounded, 1)])
    write_lines(os.path.join(folder, "cdr_in.vec"), rows_in)
    write_lines(os.path.join(folder, "cdr_out.vec"), rows_out)


GENERATORS = {"ffe": ffe_vectors, "mlse": mlse_vectors, "cdr": cdr_vectors}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write unit-bench stimulus and expected outputs.")
    parser.add_argument("unit", choices=sorted(GENERATORS))
    parser.add_argument("folder")
    parser.add_argument("--nsym", type=int, default=4)
    parser.add_argument("--cycles", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    if args.nsym not in (4, 8, 16, 128):
        parser.error("NSYM must be 128, 16, 8 or 4")
    os.makedirs(args.folder, exist_ok=True)
    GENERATORS[args.unit](args.nsym, args.cycles, args.seed, args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
