"""Per-unit layout results from each unit's summary.txt, as one table."""

import os
import sys


def read_summary(path):
    fields = {}
    with open(path) as summary:
        for line in summary:
            key, _, value = line.strip().partition(" ")
            fields[key] = value
    return fields


def timing(fields, side, corner):
    wns = fields.get(f"{side}_{corner}_wns")
    tns = fields.get(f"{side}_{corner}_tns")
    if wns is None or tns is None:
        return "none"
    return f"{float(wns):.0f}/{float(tns):.0f}"


def clock(fields):
    late = fields.get("clock_reference_WC")
    early = fields.get("clock_reference_BC")
    if late is None or early is None:
        return "none"
    return f"{float(late):.0f}/{float(early):.0f}"


def synth_cells(fields):
    words = fields.get("synth_estimate", "").split()
    return words[1] if len(words) > 2 and words[2] == "cells," else "none"


def verdict(fields):
    checks = [
        fields.get("synth_status") == "0",
        fields.get("flow_status") == "0",
        fields.get("open_nets") == "0",
        fields.get("route_drc") == "0",
        fields.get("eq_status") == "0",
        fields.get("clock_reference_WC") is not None,
    ]
    for side in ("setup", "hold"):
        for corner in ("WC", "BC"):
            wns = fields.get(f"{side}_{corner}_wns")
            checks.append(wns is not None and float(wns) >= 0)
    return "pass" if all(checks) else "FAIL"


def main(paths):
    header = ("unit", "synth cells", "cells", "macros", "open nets", "DRC", "setup WC", "hold WC",
              "setup BC", "hold BC", "clock", "eq", "minutes", "result")
    rows = []
    failed = False
    for path in paths:
        unit = os.path.basename(os.path.dirname(path))
        if not os.path.exists(path):
            rows.append((unit,) + ("none",) * 12 + ("FAIL",))
            failed = True
            continue
        fields = read_summary(path)
        eq_status = fields.get("eq_status", "none")
        result = verdict(fields)
        failed |= result != "pass"
        rows.append((
            unit,
            synth_cells(fields),
            fields.get("cells", "none"),
            fields.get("macros", "none"),
            fields.get("open_nets", "none"),
            fields.get("route_drc", "none"),
            timing(fields, "setup", "WC"),
            timing(fields, "hold", "WC"),
            timing(fields, "setup", "BC"),
            timing(fields, "hold", "BC"),
            clock(fields),
            "proved" if eq_status == "0" else f"exit {eq_status}",
            f"{int(fields.get('total_s', '0')) / 60:.0f}",
            result,
        ))
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    print("timing as WNS/TNS in ps, clock as the reference register's arrival at WC/BC in ps;")
    print("a missing figure is 'none' and fails the unit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
