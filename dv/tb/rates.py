#!/usr/bin/env python3
"""Figures of merit from the rate runs, each against its target."""

import re
import sys

FETCH_SINGLE = 6.5
FETCH_SINGLE_KERNELS = ("loops", "straight")
FETCH_AVERAGE = 4.0
REDIRECT_LATENCY = 7
MISSELECT_PCT = 4.0
DISPATCH_PCT = 5.0
DISPATCH_KERNELS = ("interp",)

RE_RATE = re.compile(r"^tb_ifu: RATE (\S+) (\S+) (.*)$")
RE_MISSELECT = re.compile(r"\((\d+) misselects, (\d+) second blocks")
RE_COUNT = re.compile(r"(\w+) (\d+)")

# Lost cycles as lk_rate_mon prints them, in print order
EMPTY_CAUSES = ("redirect_be", "redirect_dec", "redirect_align", "backend", "predictor",
                "cache_miss", "itlb_miss", "bank_conflict", "align_pair", "block_split", "fetch_fault", "fetch_late")
IDLE_CAUSES = ("redirect_be", "redirect_dec", "redirect_align", "misselect", "override",
               "ftq_full", "updq_stall", "table_update", "other")

# Overrides by cause and restart costs as lk_override_mon prints them, in print order
OVERRIDE_CAUSES = ("l0_miss", "wrong_start", "wrong_history", "sel_invalid", "indirect_exit",
                   "long_miss", "dual_off", "unnamed")
RESTART_COSTS = ("ftq_wait_cycles", "lone_blocks", "lone_next_in_l0")

# Misselects by cause as lk_rate_mon prints them, for ordinary and restart pairs
MISSELECT_CAUSES = ("exit_changed", "turned_weak", "other_update", "long_target", "alias",
                    "first_changed", "unnamed")
MISSELECT_KINDS = ("ordinary", "restart")

# fence.i rounds as lk_fence_mon prints them: counts over every measured round
FENCE_FIELDS = ("be_redirects", "be_other", "align_redirects", "align_raised", "dec_redirects",
                "refills", "refills_used", "refills_unused", "refills_repeat", "refills_cut",
                "bank_conflict", "bank_near_fill", "cycles", "instructions")
FENCE_SHOWN = ("be_redirects", "align_redirects", "dec_redirects", "refills", "refills_used",
               "refills_unused", "refills_repeat", "refills_cut", "bank_conflict", "bank_near_fill")


def read_run(out, kernel, status):
    figures = {}
    try:
        with open(f"{out}/rates_{kernel}.log") as f:
            lines = f.read().splitlines()
    except OSError:
        return figures, "no log"
    # The long build of a kernel runs under the name NAME_long
    names = (kernel, f"{kernel}_long")
    passed = any(line.startswith(tuple(f"tb_ifu: PASS {name} " for name in names)) for line in lines)
    for line in lines:
        match = RE_RATE.match(line)
        if match and match.group(1) in names:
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


def print_breakdown(measured, key, causes, misses, missing=None):
    """One row per kernel of a lost-cycle or cause line, checked to add up to its total."""
    widths = [max(len(cause), 6) for cause in causes]
    print(f"{'kernel':10} {'total':>7} {'cycles':>7} "
          + " ".join(f"{cause:>{width}}" for cause, width in zip(causes, widths)))
    for kernel, figures in measured:
        text = figures.get(key)
        parsed = breakdown(text or "", causes)
        if parsed is None:
            reason = missing or f"not measured: no {key} line in the log"
            if text is not None:
                reason = f"not measured: unparsed {key} line {text!r}"
            print(f"{kernel:10} {reason}")
            misses.append(f"{kernel}: {reason}" if missing and text is None else f"{kernel}: {key} {reason}")
            continue
        total, counts = parsed
        cycles = number(text.partition(" of ")[2].partition(":")[0]) if " of " in text else None
        print(f"{kernel:10} {total:>7} {int(cycles) if cycles else '':>7} "
              + " ".join(f"{counts[cause]:>{width}}" for cause, width in zip(causes, widths)))
        if sum(counts[cause] for cause in causes) != total:
            misses.append(f"{kernel}: {key} causes add up to {sum(counts[c] for c in causes)}, "
                          f"not to the total {total}")


def print_misselect_causes(measured, misses):
    """Misselects after warm-up by pair kind and cause, which must add up to the misselect count."""
    print()
    print("misselects after warm-up by cause:")
    widths = [max(len(cause), 6) for cause in MISSELECT_CAUSES]
    print(f"{'kernel':10} {'pairs':>8} {'total':>6} "
          + " ".join(f"{cause:>{width}}" for cause, width in zip(MISSELECT_CAUSES, widths))
          + f" {'other_history':>13}")
    for kernel, figures in measured:
        match = RE_MISSELECT.search(figures.get("misselect_pct") or "")
        counted = 0
        complete = True
        for kind in MISSELECT_KINDS:
            key = f"misselect_{kind}"
            text = figures.get(key)
            parsed = breakdown(text or "", MISSELECT_CAUSES)
            if parsed is None:
                reason = f"no {key} line in the log" if text is None else f"unparsed {key} line {text!r}"
                print(f"{kernel:10} {kind:>8} not measured: {reason}")
                misses.append(f"{kernel}: misselect causes not measured, {reason}")
                complete = False
                continue
            total, counts = parsed
            counted += total
            history = counts.get("other_history")
            print(f"{kernel:10} {kind:>8} {total:>6} "
                  + " ".join(f"{counts[cause]:>{width}}" for cause, width in zip(MISSELECT_CAUSES, widths))
                  + f" {history if history is not None else 'missing':>13}")
            if history is None:
                misses.append(f"{kernel}: {kind} misselects have no other_history count")
            if sum(counts[cause] for cause in MISSELECT_CAUSES) != total:
                misses.append(f"{kernel}: {kind} misselect causes do not add up to {total}")
            if counts["unnamed"] > 0:
                misses.append(f"{kernel}: {counts['unnamed']} {kind} misselects with no named cause")
        if complete and match and counted != int(match.group(1)):
            misses.append(f"{kernel}: misselect causes add up to {counted}, not to the "
                          f"{match.group(1)} misselects counted")
    print("alias: the entry was last written for a pair from another block (or, for a restart pair,")
    print("not by a restart at the same target). first_changed: by the same block, whose next block")
    print("has since changed. The rest were written for the same first block, whose code now differs")
    print("while it is firm (exit_changed) or weak (turned_weak), whose code is the same with another")
    print("history update (other_update), or whose SEL_LONG code met another second-block target of")
    print("the block before (long_target). other_history (not a cause, and not counted for alias):")
    print("the block the key belongs to was looked up with other 160 newest global history bits or")
    print("another path history than at the write, so a longer key could tell the two apart.")


def print_fence_rounds(measured, misses):
    """Per fence.i round: redirects, refills and bank-conflict cycles of every kernel with one."""
    print()
    print("per fence.i round after warm-up (kernels with a fence.i):")
    header = f"{'kernel':10} {'rounds':>6} {'cycles':>7} {'insts':>6} " + " ".join(
        f"{field:>{max(len(field), 6)}}" for field in FENCE_SHOWN)
    printed = False
    for kernel, figures in measured:
        text = figures.get("fence_rounds")
        if text is None:
            print(f"{kernel:10} not measured: no fence_rounds line in the log")
            misses.append(f"{kernel}: fence.i rounds not measured, no line in the log")
            continue
        head, _, tail = text.partition(":")
        rounds = number(head)
        counts = dict((name, int(value)) for name, value in RE_COUNT.findall(tail))
        if rounds is None or any(field not in counts for field in FENCE_FIELDS):
            print(f"{kernel:10} not measured: unparsed fence_rounds line {text!r}")
            misses.append(f"{kernel}: unparsed fence_rounds line")
            continue
        if rounds == 0:
            continue
        if not printed:
            print(header)
            printed = True
        rounds = int(rounds)
        print(f"{kernel:10} {rounds:>6} {counts['cycles'] / rounds:>7.1f} "
              f"{counts['instructions'] / rounds:>6.1f} "
              + " ".join(f"{counts[field] / rounds:>{max(len(field), 6)}.2f}" for field in FENCE_SHOWN))
    if not printed:
        print("no kernel ran a fence.i after warm-up")
    print("be_redirects counts the fence.i itself. refills_used: the line delivered a micro-op after")
    print("the request in the same round. refills_repeat: a second request for a line in one round.")
    print("refills_cut: refills in flight when the fence.i came, which it drops. bank_near_fill: bank")
    print("conflict cycles within 4 cycles of an R beat.")


def print_dispatch(measured, misses):
    """Indirect jumps and returns after warm-up, and the dispatch jump's misprediction share."""
    print()
    print("indirect jumps and returns after warm-up (mispredicted of executed); dispatch, the indirect")
    print(f"jump executed most often, target < {DISPATCH_PCT}% on {', '.join(DISPATCH_KERNELS)}:")
    for kernel, figures in measured:
        counts = figures.get("indirect_mispredicts")
        if counts is not None:
            counts = counts.partition(": ")[2] or counts
        dispatch = figures.get("dispatch_mispredict_pct")
        print(f"{kernel:10} {counts if counts is not None else 'not measured: no indirect_mispredicts line'}")
        if dispatch is None:
            dispatch = "not measured: no dispatch_mispredict_pct line in the log"
        value = number(dispatch)
        print(f"{'':10} dispatch {dispatch}")
        if kernel not in DISPATCH_KERNELS:
            continue
        if value is None:
            misses.append(f"{kernel}: dispatch misprediction share {dispatch}")
        elif value >= DISPATCH_PCT:
            misses.append(f"{kernel}: dispatch misprediction share {value:.2f}% not below {DISPATCH_PCT}%")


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

    # Warm-up up to the marker, and the instructions measured after it
    for kernel, figures in measured:
        text = figures.get("warmup")
        if text is None:
            print(f"{kernel:10} warm-up: no marker line in the log")
            misses.append(f"{kernel}: no warm-up marker line in the log")
        else:
            print(f"{kernel:10} warm-up {text}")

    if rates and all(rate is not None for rate in rates):
        average = sum(rates) / len(rates)
        print(f"average fetch rate over {len(rates)} kernels: {average:.2f} (target >= {FETCH_AVERAGE})")
        if average < FETCH_AVERAGE:
            misses.append(f"average fetch rate {average:.2f} below {FETCH_AVERAGE}")
    else:
        print("average fetch rate: not measured, a kernel has no fetch rate")
        misses.append("average fetch rate: not measured")

    # Misselects, checked on every kernel. The share over the set is printed for information only,
    # because the target holds for each kernel and a large kernel would hide a small one's misses.
    print()
    print(f"{'kernel':10} {'misselect rate (target < ' + str(MISSELECT_PCT) + '% on every kernel)':>40}")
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
        note = ""
        if value is not None and value >= MISSELECT_PCT:
            note = "  miss"
        print(f"{kernel:10} {text:>40}{note}")
        total_misselects += int(match.group(1))
        total_seconds += int(match.group(2))
        if value is None:
            misses.append(f"{kernel}: misselect rate {text}")
        elif value >= MISSELECT_PCT:
            misses.append(f"{kernel}: misselect rate {value:.2f}% not below {MISSELECT_PCT}%")
    if not set_complete or not measured or len(measured) != len(runs):
        print("misselect rate pooled over the set (information): not given, a kernel has no figure")
    elif total_seconds == 0:
        print("misselect rate pooled over the set (information): not given, no second block")
    else:
        share = 100.0 * total_misselects / total_seconds
        print(f"misselect rate pooled over the set (information, not a target): {share:.2f}% "
              f"({total_misselects} of {total_seconds} second blocks)")

    print_misselect_causes(measured, misses)

    # Where the cycles went: no micro-op delivered, and no block predicted
    for key, causes, title in (("empty_cycles", EMPTY_CAUSES, "cycles with no micro-op taken"),
                               ("idle_cycles", IDLE_CAUSES, "cycles with no block predicted")):
        print()
        print(f"{title}, after warm-up, by cause:")
        print_breakdown(measured, key, causes, misses)
    print("predictor: the next block was not yet in the FTQ, or was written fewer cycles before than the")
    print("shortest lag from an FTQ write to delivery. Later waits go to a cache miss, an ITLB miss or a")
    print("bank conflict seen since the block was written or the last micro-op was taken, and otherwise")
    print("to fetch_late. align_pair: the second block of a pair came a cycle or more after the first.")
    print("block_split: the rest of a block came a cycle or more after its first micro-ops.")
    print("fetch_fault: the last micro-op taken carried a fetch fault, so nothing follows until the")
    print("back end redirects.")
    for kernel, figures in measured:
        if "delivery_lag" in figures:
            print(f"  {kernel}: {figures['delivery_lag']}")

    # Bank conflicts: F0 cycles in which a half-line waited for its bank
    print()
    print("bank conflicts after warm-up (cycles with o_events.bank_conflict):")
    for kernel, figures in measured:
        count = number(figures.get("bank_conflict", ""))
        if count is None:
            print(f"{kernel:10} not measured: no bank_conflict line in the log")
            misses.append(f"{kernel}: bank conflict cycles not measured, no line in the log")
            continue
        cycles = number(figures.get("empty_cycles", "").partition(" of ")[2].partition(":")[0])
        share = f" ({100.0 * count / cycles:.2f}% of {int(cycles)} cycles)" if cycles else ""
        print(f"{kernel:10} {int(count):>8}{share}")

    # P2 overrides by cause, when the run log carries them
    print()
    print("P2 overrides after warm-up, by cause:")
    print_breakdown(measured, "override_causes", OVERRIDE_CAUSES, misses,
                    missing="override causes: not measured")
    print("wrong_start and wrong_history: the claim's start or history update differs from P2's pair.")
    print("sel_invalid, indirect_exit, long_miss, dual_off: the claim names a second block where P2")
    print("finds none, because the last block's select entry is invalid, it exits through an indirect")
    print("call or jump, its code is SEL_LONG and it missed the target array, or dual blocks are off.")
    for kernel, figures in measured:
        parsed = breakdown(figures.get("override_causes", ""), OVERRIDE_CAUSES)
        if parsed is not None and parsed[1]["unnamed"] > 0:
            misses.append(f"{kernel}: {parsed[1]['unnamed']} overrides with no named cause")

    # Restarts and what each costs: cycles to the first FTQ write and lone restart blocks
    print()
    print("restarts after warm-up and their cost:")
    print(f"{'kernel':10} {'restarts':>9} " + " ".join(f"{c:>16}" for c in RESTART_COSTS)
          + f" {'wait/restart':>13} {'lone/restart':>13}")
    for kernel, figures in measured:
        parsed = breakdown(figures.get("restart_cost", ""), RESTART_COSTS)
        if parsed is None:
            print(f"{kernel:10} not measured: no restart_cost line in the log")
            misses.append(f"{kernel}: restart_cost not measured, no line in the log")
            continue
        total, counts = parsed
        per = [f"{counts[c] / total:>13.2f}" if total else f"{'-':>13}"
               for c in ("ftq_wait_cycles", "lone_blocks")]
        print(f"{kernel:10} {total:>9} " + " ".join(f"{counts[c]:>16}" for c in RESTART_COSTS)
              + " " + " ".join(per))

    print_fence_rounds(measured, misses)
    print_dispatch(measured, misses)

    print("misses:" if misses else "misses: none")
    for miss in misses:
        print(f"  {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
