import os

import numpy as np

from .lane import Stimulus, Transfer


class TraceError(Exception):
    pass


def read_columns(path, columns):
    """Lines of a trace file split into columns, checked for count and hex."""
    if not os.path.isfile(path):
        raise TraceError("%s: missing" % path)
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != columns:
                raise TraceError("%s:%d: %d fields, expected %d" % (path, number, len(fields), columns))
            rows.append(fields)
    if not rows:
        raise TraceError("%s: empty" % path)
    for column in range(columns):
        try:
            int(rows[0][column], 16)
        except ValueError:
            raise TraceError("%s:1: field %d is not hex" % (path, column + 1))
    return rows


def hex_numbers(values, path):
    try:
        return np.array([int(v, 16) for v in values], dtype=np.int64)
    except ValueError as error:
        raise TraceError("%s: %s" % (path, error))


def hex_fields(values, width, count, signed, path, rows=4096):
    """Unpack wide hex words into count fields of width bits, field 0 in the LSBs."""
    total = width * count
    digits = -(-total // 4)
    padded = digits + (digits & 1)
    if any(len(v) > digits for v in values):
        raise TraceError("%s: field wider than %d bits" % (path, total))
    weights = (1 << np.arange(width, dtype=np.int64))
    fields = np.zeros((len(values), count), dtype=np.int64)
    for start in range(0, len(values), rows):
        part = values[start:start + rows]
        try:
            raw = bytes.fromhex("".join(v.rjust(padded, "0") for v in part))
        except ValueError as error:
            raise TraceError("%s: %s" % (path, error))
        bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8).reshape(len(part), padded // 2), axis=1)
        bits = bits[:, ::-1][:, :total].reshape(len(part), count, width)
        fields[start:start + len(part)] = bits @ weights
    if signed:
        fields = np.where(fields >> (width - 1), fields - (1 << width), fields)
    return fields


def signed(values, width):
    return np.where(values >> (width - 1), values - (1 << width), values)


class Trace:
    """One test's trace folder."""

    def __init__(self, folder):
        self.folder = folder
        self.meta = self._meta()
        try:
            self.nsym = int(self.meta["nsym"])
        except (KeyError, ValueError):
            raise TraceError("%s: meta.trc has no nsym" % folder)
        self.streams = {}

    def path(self, name):
        return os.path.join(self.folder, name)

    def _meta(self):
        path = self.path("meta.trc")
        if not os.path.isfile(path):
            raise TraceError("%s: missing" % path)
        meta = {}
        with open(path) as handle:
            for line in handle:
                parts = line.split(None, 1)
                if parts:
                    meta[parts[0]] = parts[1].strip() if len(parts) > 1 else ""
        return meta

    def has(self, name):
        return os.path.isfile(self.path(name))

    def _cycles(self, rows, path):
        cycles = hex_numbers([r[0] for r in rows], path)
        if not np.array_equal(cycles, np.arange(len(cycles))):
            raise TraceError("%s: cycles are not 0, 1, 2, ..." % path)
        return cycles

    def stimulus(self):
        nsym = self.nsym
        path = self.path("adc.trc")
        rows = read_columns(path, 4)
        self._cycles(rows, path)
        rst_n = hex_numbers([r[1] for r in rows], path).astype(bool)
        valid = hex_numbers([r[2] for r in rows], path).astype(bool)
        adc = hex_fields([r[3] for r in rows], 7, nsym, True, path)
        transfers = []
        path = self.path("apb.trc")
        if not os.path.isfile(path):
            raise TraceError("%s: missing" % path)
        if os.path.getsize(path):
            for fields in read_columns(path, 9):
                cycle, setup, write, address, data, strobe, _, rdata, error = (int(v, 16) for v in fields)
                transfer = Transfer(cycle, write, address, data, strobe, setup)
                transfer.seen = (rdata, error)
                transfers.append(transfer)
        stimulus = Stimulus(nsym, rst_n, valid, adc, transfers)
        stimulus.deposits = self.deposits()
        return stimulus

    def deposits(self):
        """Counter values the testbench forced after the edge of each record."""
        path = self.path("deposit.trc")
        if not os.path.isfile(path) or not os.path.getsize(path):
            return []
        names = ("event", "prbs_bits", "prbs_errs", "hist")
        found = []
        for fields in read_columns(path, 4):
            cycle, kind, index, value = (int(v, 16) for v in fields)
            if kind >= len(names):
                raise TraceError("%s: unknown deposit kind %d" % (path, kind))
            found.append((cycle, names[kind], index, value))
        return found

    def stream(self, name):
        """Columns of one stream as named arrays."""
        nsym = self.nsym
        layouts = {
            "out": [("pi_code", 7, 1, False), ("vga_code", 6, 1, False), ("rx_valid", 1, 1, False),
                    ("rx_data", 1, 2 * nsym, False), ("rx_lock", 1, 1, False), ("irq", 1, 1, False)],
            "loop": [("phase", 17, 1, False), ("integral", 22, 1, True), ("agc", 16, 1, False),
                     ("state", 3, 1, False), ("epoch", 1, 1, False)],
            "acq": [("step", 2, 1, False), ("slew_phase", 7, 1, False), ("pick", 7, 1, False),
                    ("reference", 15, 1, False)],
            "bank": [("bank", 16, 24, False)],
            "y": [("valid", 1, 1, False), ("y", 9, nsym, True)],
            "slc": [("valid", 1, 1, False), ("d", 2, nsym, False), ("u", 10, nsym, True)],
            "pd": [("valid", 1, 1, False), ("z", 27, 1, True), ("trans", 8, 1, False)],
            "mlse": [("valid", 1, 1, False), ("d", 2, nsym, False)],
        }
        path = self.path(name + ".trc")
        layout = layouts[name]
        rows = read_columns(path, len(layout) + 1)
        self._cycles(rows, path)
        columns = {}
        for index, (field, width, count, is_signed) in enumerate(layout, 1):
            values = [r[index] for r in rows]
            if count == 1:
                numbers = hex_numbers(values, path)
                if numbers.max(initial=0) >> width:
                    raise TraceError("%s: %s wider than %d bits" % (path, field, width))
                columns[field] = signed(numbers, width) if is_signed else numbers
            else:
                columns[field] = hex_fields(values, width, count, is_signed, path)
        return columns

    def symbols(self):
        """Transmitted level indices by symbol number, from sym.trc."""
        path = self.path("sym.trc")
        rows = read_columns(path, 2)
        first = hex_numbers([r[0] for r in rows], path)
        levels = hex_fields([r[1] for r in rows], 2, self.nsym, False, path)
        if np.any(np.diff(first) != self.nsym):
            raise TraceError("%s: symbol lines are not consecutive" % path)
        return int(first[0]), levels.reshape(-1)
