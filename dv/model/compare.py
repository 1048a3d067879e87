import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.lane import Lane  # noqa: E402
from model.logs import Trace, TraceError  # noqa: E402

# fields compared only in cycles whose valid field the model sets
GATED = {
    "out": ("rx_valid", ["rx_data"]),
    "y": ("valid", ["y"]),
    "slc": ("valid", ["d", "u"]),
    "pd": ("valid", ["z", "trans"]),
    "mlse": ("valid", ["d"]),
}
STREAMS = ["out", "loop", "acq", "bank", "y", "slc", "pd", "mlse"]


def first_mismatch(expected, seen, mask=None):
    """(row, column, expected, seen, count) of the first difference, or None."""
    if expected.shape != seen.shape:
        raise TraceError("shape %s, model %s" % (seen.shape, expected.shape))
    differ = expected != seen
    if differ.ndim > 1:
        differ = differ.reshape(len(differ), -1)
        rows = differ.any(axis=1)
    else:
        rows = differ
    if mask is not None:
        rows = rows & mask
    count = int(np.count_nonzero(rows))
    if not count:
        return None
    row = int(np.argmax(rows))
    if differ.ndim > 1:
        column = int(np.argmax(differ[row]))
        return row, column, int(expected.reshape(len(expected), -1)[row, column]), \
            int(seen.reshape(len(seen), -1)[row, column]), count
    return row, None, int(expected[row]), int(seen[row]), count


def compare_stream(name, lane, trace):
    seen = trace.stream(name)
    expected = lane.streams([name])[name]
    results = []
    gate_field, gated = GATED.get(name, (None, []))
    mask = expected[gate_field].astype(bool) if gate_field else None
    for field, values in expected.items():
        if field not in seen:
            raise TraceError("%s.trc: no field %s" % (name, field))
        found = first_mismatch(values, seen[field], mask if field in gated else None)
        if found:
            results.append((field,) + found)
    return results


def wait_problem(transfer, lane):
    """Why the wait states of a transfer break the interface rules, or None."""
    from model import registers as reg
    edge, setup = transfer.edge, transfer.setup
    if setup is None:
        return None
    waits = edge - setup - 1
    if edge >= len(lane.hard):
        return None
    if lane.hard[edge]:
        return "completed while the internal reset was asserted"
    if lane.hard[setup:edge].any():
        return None
    if transfer.write or transfer.address != reg.HIST_DATA:
        return None if waits == 0 else "%d wait states, expected none" % waits
    if transfer.error:
        return None if waits <= 8 else "%d wait states on an error response" % waits
    swept = [end for start, end in lane.sweeps if start <= edge and end >= setup]
    latest = max(swept) + 10 if swept else setup + 10
    if waits < 1 or edge > latest:
        return "%d wait states on HIST_DATA%s" % (waits, " after a sweep" if swept else "")
    return None


def compare_apb(transfers, lane=None):
    mismatches = []
    for transfer in transfers:
        seen_data, seen_error = transfer.seen
        expected_data = 0 if transfer.write else transfer.rdata
        transfer.problem = wait_problem(transfer, lane) if lane is not None else None
        if seen_error != int(transfer.error) or (not transfer.write and seen_data != expected_data):
            mismatches.append(transfer)
        elif transfer.problem:
            mismatches.append(transfer)
    return mismatches


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare a lane trace folder with the bit-true model.")
    parser.add_argument("folder")
    parser.add_argument("--streams", default=",".join(STREAMS + ["apb"]),
                        help="comma-separated streams to compare (default all)")
    args = parser.parse_args(argv)
    wanted = [s for s in args.streams.split(",") if s]
    unknown = set(wanted) - set(STREAMS + ["apb"])
    if unknown:
        print("unknown stream %s" % ", ".join(sorted(unknown)))
        return 2

    start = time.time()
    failed = False
    try:
        trace = Trace(args.folder)
        stimulus = trace.stimulus()
        lane = Lane(trace.nsym).run(stimulus)
        cycles = len(stimulus.rst_n)
        for name in wanted:
            if name == "apb":
                bad = compare_apb(stimulus.transfers, lane)
                if bad:
                    failed = True
                    first = bad[0]
                    print("MISMATCH apb: cycle %d, %s 0x%03x, expected data 0x%08x error %d, seen data 0x%08x "
                          "error %d%s (%d transfers)" % (first.edge, "write" if first.write else "read",
                                                         first.address, 0 if first.write else first.rdata,
                                                         int(first.error), first.seen[0], first.seen[1],
                                                         ", " + first.problem if first.problem else "", len(bad)))
                else:
                    print("match    apb: %d transfers" % len(stimulus.transfers))
                continue
            results = compare_stream(name, lane, trace)
            if not results:
                print("match    %s: %d cycles" % (name, cycles))
            for field, row, column, expected, seen, count in results:
                failed = True
                where = field if column is None else "%s[%d]" % (field, column)
                print("MISMATCH %s: cycle %d, %s, expected %d, seen %d (%d cycles differ)"
                      % (name, row, where, expected, seen, count))
        if lane.spread > 126:
            failed = True
            print("MISMATCH mlse: path-metric spread %d exceeds the modulo order" % lane.spread)
    except TraceError as error:
        print("ERROR %s" % error)
        return 2
    print("%s in %.1f s" % ("FAIL" if failed else "PASS", time.time() - start))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
