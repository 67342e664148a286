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
RE_MISSELECT = re.compile(r"\((\d+) misselects, (\d+) second blocks")
RE_COUNT = re.compile(r"(\w+) (\d+)")

# Lost cycles as lk_rate_mon prints them, in print order
EMPTY_CAUSES = ("redirect_be", "redirect_dec", "redirect_align", "cache_miss", "backend",
                "unattributed")
IDLE_CAUSES = ("redirect_be", "redirect_dec", "redirect_align", "misselect", "override",
               "ftq_full", "updq_stall", "table_update", "other")

# Overrides by cause and restart costs as lk_override_mon prints them, in print order
OVERRIDE_CAUSES = ("l0_miss", "wrong_start", "wrong_history", "fill", "other")
RESTART_COSTS = ("ftq_wait_cycles", "lone_blocks", "lone_next_in_l0")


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
                         if name in ("fetch_rate", "redirect_latency", "misselect_pct"))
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


def breakdown(text, causes):
    """Total and per-cause counts of one lost-cycle line, or None when a cause is missing."""
    head, _, tail = text.partition(": ")
    total = number(head)
    counts = dict((name, int(value)) for name, value in RE_COUNT.findall(tail))
    if total is None or any(cause not in counts for cause in causes):
        return None
    return int(total), counts


def main():
    out, status_file = sys.argv[1], sys.argv[2]
    runs = []
    with open(status_file) as f:
        for line in f:
            kernel, status = line.split()
            runs.append((kernel, int(status)))

    misses = []
    rates = []
    measured = []
    print(f"{'kernel':10} {'fetch rate':>34} {'redirect latency':>40}")
    for kernel, status in runs:
        figures, problem = read_run(out, kernel, status)
        if problem:
            print(f"{kernel:10} not measured: {problem}")
            misses.append(f"{kernel}: not measured, {problem}")
            rates.append(None)
            continue
        measured.append((kernel, figures))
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

    # Misselects per kernel and over the set
    print()
    print(f"{'kernel':10} {'misselect rate (target < ' + str(MISSELECT_PCT) + '%)':>40}")
    total_misselects = 0
    total_seconds = 0
    set_complete = True
    for kernel, figures in measured:
        text = figures.get("misselect_pct")
        match = RE_MISSELECT.search(text or "")
        if text is None or match is None:
            print(f"{kernel:10} {'not measured: no figure in the log':>40}")
            misses.append(f"{kernel}: misselect rate not measured, no figure in the log")
            set_complete = False
            continue
        value = number(text)
        print(f"{kernel:10} {text:>40}")
        total_misselects += int(match.group(1))
        total_seconds += int(match.group(2))
        if value is None:
            misses.append(f"{kernel}: misselect rate {text}")
        elif value >= MISSELECT_PCT:
            misses.append(f"{kernel}: misselect rate {value:.2f}% not below {MISSELECT_PCT}%")
    if not set_complete or not measured or len(measured) != len(runs):
        print("misselect rate over the set: not measured, a kernel has no figure")
        misses.append("misselect rate over the set: not measured")
    elif total_seconds == 0:
        print("misselect rate over the set: not measured, no second block after warm-up")
        misses.append("misselect rate over the set: not measured, no second block after warm-up")
    else:
        share = 100.0 * total_misselects / total_seconds
        print(f"misselect rate over the set: {share:.2f}% ({total_misselects} of {total_seconds} "
              f"second blocks, target < {MISSELECT_PCT}%)")
        if share >= MISSELECT_PCT:
            misses.append(f"misselect rate over the set {share:.2f}% not below {MISSELECT_PCT}%")

    # Where the cycles went: no micro-op delivered, and no block predicted
    for key, causes, title in (("empty_cycles", EMPTY_CAUSES, "cycles with no micro-op taken"),
                               ("idle_cycles", IDLE_CAUSES, "cycles with no block predicted")):
        print()
        print(f"{title}, after warm-up, by cause:")
        print(f"{'kernel':10} {'lost':>7} {'cycles':>7} " + " ".join(f"{c:>14}" for c in causes))
        for kernel, figures in measured:
            parsed = breakdown(figures.get(key, ""), causes)
            if parsed is None:
                print(f"{kernel:10} not measured: no {key} line in the log")
                misses.append(f"{kernel}: {key} breakdown not measured, no line in the log")
                continue
            lost, counts = parsed
            cycles = number(figures[key].partition(" of ")[2].partition(":")[0])
            print(f"{kernel:10} {lost:>7} {int(cycles or 0):>7} "
                  + " ".join(f"{counts[c]:>14}" for c in causes))
    # P2 overrides by cause and the cost of restarts, as lk_override_mon prints them
    for key, causes, title in (("override_causes", OVERRIDE_CAUSES, "P2 overrides after warm-up, by cause"),
                               ("restart_cost", RESTART_COSTS, "restarts after warm-up and their cost")):
        print()
        print(f"{title}:")
        print(f"{'kernel':10} {'total':>9} " + " ".join(f"{c:>16}" for c in causes))
        for kernel, figures in measured:
            parsed = breakdown(figures.get(key, ""), causes)
            if parsed is None:
                print(f"{kernel:10} not measured: no {key} line in the log")
                misses.append(f"{kernel}: {key} not measured, no line in the log")
                continue
            total, counts = parsed
            print(f"{kernel:10} {total:>9} " + " ".join(f"{counts[c]:>16}" for c in causes))
    print("unattributed: no micro-op taken with no redirect or cache miss pending; the fetch side "
          "(bank conflicts, predictor bubbles that reach delivery) has no observation point")
    unmeasured = [kernel for kernel, figures in measured
                  if figures.get("bank_conflict", "not measured").startswith("not measured")]
    if unmeasured or not measured:
        print("bank conflicts: not measured, no observation point shows the cache bank arbitration")
        misses.append("bank conflict cycles: not measured, no observation point")

    print("misses:" if misses else "misses: none")
    for miss in misses:
        print(f"  {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
