#!/usr/bin/env python3
"""Misselects and fetch rate of the generated counted-loop kernels of make loopset."""

import argparse
import re
import sys

MISSELECT_PCT = 4.0

RE_PASS = re.compile(r"^tb_ifu: PASS (\S+) seed \d+: (\d+) instructions matched in (\d+) cycles")
RE_MISSELECT = re.compile(r"^tb_ifu: RATE (\S+) misselect_pct (\S+) \((\d+) misselects, (\d+) second blocks")
RE_FETCH = re.compile(r"^tb_ifu: RATE (\S+) fetch_rate (\S+)$")
RE_MEASURED = re.compile(r"^tb_ifu: RATE (\S+) idle_cycles \d+ of (\d+):")
RE_MISSELECT_FAIL = re.compile(r"misselect rate \S+% (after warm-up, )?not below")


def read_status(build, name):
    try:
        with open(f"{build}/loopset/{name}.status") as f:
            fields = f.read().split()
        return int(fields[1]), int(fields[2])
    except (OSError, IndexError, ValueError):
        return None, None


def read_run(build, name):
    """Figures of one run and the reason it failed other than on misselects, if it did."""
    status, seconds = read_status(build, name)
    row = {"name": name, "seconds": seconds}
    if status is None:
        return row, "no status, the run did not finish"
    try:
        with open(f"{build}/tb/{name}.log") as f:
            lines = f.read().splitlines()
    except OSError:
        return row, f"no simulation log (exit {status}), see {build}/loopset/{name}.make.log"

    other = []
    for line in lines:
        match = RE_PASS.match(line)
        if match and match.group(1) == name:
            row["cycles"] = int(match.group(3))
        match = RE_MISSELECT.match(line)
        if match and match.group(1) == name:
            row["pct"] = float(match.group(2))
            row["misselects"] = int(match.group(3))
            row["second"] = int(match.group(4))
        match = RE_FETCH.match(line)
        if match and match.group(1) == name:
            row["fetch"] = match.group(2)
        match = RE_MEASURED.match(line)
        if match and match.group(1) == name:
            row["measured"] = int(match.group(2))
        if line.startswith(("tb_ifu: FAIL", "ERROR", "FATAL")) and not RE_MISSELECT_FAIL.search(line):
            other.append(line)

    if other:
        return row, f"exit {status}: {other[0]}"
    for key, what in (("cycles", "PASS line"), ("pct", "misselect line"), ("fetch", "fetch rate"),
                      ("measured", "measured cycles")):
        if key not in row:
            return row, f"exit {status}, no {what} in the log"
    if status != 0 and row["pct"] < MISSELECT_PCT:
        return row, f"exit {status} with misselects below {MISSELECT_PCT:g}%"
    row["warmup"] = row["cycles"] - row["measured"]
    return row, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()

    header = ("kernel", "misselects", "second blocks", "misselect %", "fetch rate", "warm-up cycles",
              "measured cycles", "run s", "result")
    rows = []
    high = []
    failed = []
    for name in args.names:
        row, problem = read_run(args.build, name)
        if problem:
            failed.append(f"{name}: {problem}")
            result = "run failed"
        elif row["pct"] >= MISSELECT_PCT:
            high.append(name)
            result = f"miss, not below {MISSELECT_PCT:g}%"
        else:
            result = "ok"
        rows.append((name, str(row.get("misselects", "-")), str(row.get("second", "-")),
                     f"{row['pct']:.2f}" if "pct" in row else "-", row.get("fetch", "-"),
                     str(row.get("warmup", "-")), str(row.get("measured", "-")),
                     str(row["seconds"]) if row.get("seconds") is not None else "-", result))

    widths = [max(len(line[column]) for line in rows + [header]) for column in range(len(header))]
    for line in [header] + rows:
        print("  ".join(cell.rjust(width) if 0 < column < len(header) - 1 else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(line, widths))).rstrip())

    measured = [row for row in rows if row[3] != "-" and row[-1] != "run failed"]
    if measured:
        worst = max(measured, key=lambda row: float(row[3]))
        print(f"worst misselect share {worst[3]}% on {worst[0]}; {len(high)} of {len(rows)} kernels at or "
              f"above {MISSELECT_PCT:g}%, {len(failed)} runs failed otherwise")
    for line in failed:
        print(line)
    if high or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
