#!/usr/bin/env python3
"""Figures of merit from the rate runs, each against its target."""

import re
import sys

FETCH_SINGLE = 6.5
FETCH_SINGLE_KERNELS = ("loops", "straight")
FETCH_AVERAGE = 4.0
REDIRECT_LATENCY = 7
MISSELECT_PCT = 4.0

RE_RATE = re.compile(r"^tb_ifu: RATE (\S+) (\S+) (.*)$")


def read_run(out, kernel, status):
    figures = {}
    try:
        with open(f"{out}/rates_{kernel}.log") as f:
            lines = f.read().splitlines()
    except OSError:
        return figures, "no log"
    passed = any(line.startswith(f"tb_ifu: PASS {kernel} ") for line in lines)
    for line in lines:
        match = RE_RATE.match(line)
        if match and match.group(1) == kernel:
            figures[match.group(2)] = match.group(3)
    if status != 0 or not passed:
        first = next((line for line in lines if line.startswith(("tb_ifu: FAIL", "ERROR", "FATAL"))), "")
        seen = ", ".join(f"{name} {value.split(' (')[0]}" for name, value in figures.items()
                         if name != "misselect")
        problem = f"run failed (exit {status}) {first}".strip()
        if seen:
            problem += f"; the failed run showed {seen}"
        return {}, problem
    return figures, None


def number(text):
    try:
        return float(text.split()[0])
    except (ValueError, IndexError):
        return None


def main():
    out, status_file = sys.argv[1], sys.argv[2]
    runs = []
    with open(status_file) as f:
        for line in f:
            kernel, status = line.split()
            runs.append((kernel, int(status)))

    misses = []
    rates = []
    print(f"{'kernel':10} {'fetch rate':>34} {'redirect latency':>40}")
    for kernel, status in runs:
        figures, problem = read_run(out, kernel, status)
        if problem:
            print(f"{kernel:10} not measured: {problem}")
            misses.append(f"{kernel}: not measured, {problem}")
            rates.append(None)
            continue
        fetch = figures.get("fetch_rate", "not measured: no figure in the log")
        latency = figures.get("redirect_latency", "not measured: no figure in the log")
        fetch_value = number(fetch)
        latency_value = number(latency)
        rates.append(fetch_value)
        fetch_note = ""
        if kernel in FETCH_SINGLE_KERNELS:
            fetch_note = f" (target >= {FETCH_SINGLE})"
            if fetch_value is None:
                misses.append(f"{kernel}: fetch rate {fetch}")
            elif fetch_value < FETCH_SINGLE:
                misses.append(f"{kernel}: fetch rate {fetch_value:.2f} below {FETCH_SINGLE}")
        latency_note = f" (target <= {REDIRECT_LATENCY})"
        if latency_value is None:
            misses.append(f"{kernel}: redirect latency {latency}")
        elif latency_value > REDIRECT_LATENCY:
            misses.append(f"{kernel}: redirect latency {latency_value:.0f} above {REDIRECT_LATENCY}")
        print(f"{kernel:10} {fetch + fetch_note:>34} {latency + latency_note:>40}")

    if rates and all(rate is not None for rate in rates):
        average = sum(rates) / len(rates)
        print(f"average fetch rate over {len(rates)} kernels: {average:.2f} (target >= {FETCH_AVERAGE})")
        if average < FETCH_AVERAGE:
            misses.append(f"average fetch rate {average:.2f} below {FETCH_AVERAGE}")
    else:
        print("average fetch rate: not measured, a kernel has no fetch rate")
        misses.append("average fetch rate: not measured")
    print(f"misselect rate: not measured: one block per prediction (target < {MISSELECT_PCT}%)")
    misses.append("misselect rate: not measured, one block per prediction")

    print("misses:" if misses else "misses: none")
    for miss in misses:
        print(f"  {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
