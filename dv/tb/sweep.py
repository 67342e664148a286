#!/usr/bin/env python3
"""Top-level runs over the kernels and directed programs on settings the CI runs do not use."""

import argparse
import concurrent.futures
import os
import random
import re
import signal
import subprocess
import sys
import time

KERNELS = ("loops", "loops_bits", "straight", "interp", "recurse", "ptrchase", "sort", "selfmod",
           "vm_sv39")
CASES = ("callret", "restart_pairs", "pair_callret", "pair_bank", "pair_mix", "sel_phase",
         "two_exits", "dispatch_pairs", "counted_loops", "traps", "irq_empty", "fence_stale",
         "sfence_walk", "sfence_ops", "sfence_spare", "synonym", "straddle", "straddle_itlb",
         "redirect_meet", "redirect_meet_dec", "rlast_squash", "false_half", "jump_to_call",
         "multi_hit", "fectl_mid")
CASE_FENCES = ("fence_stale", "sfence_walk", "sfence_ops", "sfence_spare", "false_half",
               "jump_to_call", "redirect_meet_dec", "synonym")

# sfence.vma operands the back end cannot see, where every one holds a single known value
PROGRAM_ARGS = {
    "sfence_ops": ["+SFENCE_RS1=40601000", "+SFENCE_RS2=5"],
    "sfence_spare": ["+SFENCE_RS1=40602000", "+SFENCE_RS2=6"],
}
VM_SFENCE_ASID = "+SFENCE_RS2=6"

RE_PASS = re.compile(r"^tb_ifu: PASS \S+ seed \d+: (\d+) instructions matched in (\d+) cycles")
RE_HIST = re.compile(r"(\d+) history checks")
RE_PRED = re.compile(r"^tb_ifu: PRED (\d+) lookups compared with the reference model, (\d+) mismatched")
RE_FIRST = re.compile(r"^(tb_ifu: FAIL|ERROR|FATAL|%Error|Error)")
RE_CYCLE = re.compile(r"cycle (\d+)")


def line(index, settings, plusargs):
    text = " ".join(f"{key}={value}" for key, value in settings.items())
    if plusargs:
        text += ' RUN_ARGS="' + " ".join(plusargs) + '"'
    return f"sweep_{index:03d}\t{text}"


# Broad draws: every kernel in turn, each setting uniform over its range
def draw_broad(seed, rounds, first):
    rng = random.Random(seed)
    index = first
    lines = []
    for _ in range(rounds):
        for kernel in KERNELS:
            settings = {
                "PROG": f"sw/{kernel}.c",
                "SEED": rng.randint(1000, 99999),
                "STALL": rng.randint(0, 60),
                "RESOLVE": rng.randint(4, 30),
                "ITLB_LAT": rng.randint(1, 80),
                "L2_LAT": rng.randint(1, 80),
            }
            plusargs = []
            if rng.random() < 0.6:
                settings["IRQ_EVERY"] = rng.randint(120, 2500)
            if rng.random() < 0.35:
                plusargs += [f"+FOLLOW_EVERY={rng.randint(1, 6)}", f"+FOLLOW_GAP={rng.randint(1, 5)}"]
            if kernel in ("selfmod", "vm_sv39") and rng.random() < 0.5:
                plusargs.append(f"+FENCE_HOLD={rng.randint(4, 120)}")
                if rng.random() < 0.5:
                    plusargs.append(f"+FENCE_HOLD_COUNT={rng.randint(1, 40)}")
            if kernel == "vm_sv39" and rng.random() < 0.5:
                plusargs.append(VM_SFENCE_ASID)
            if rng.random() < 0.2:
                plusargs.append(f"+AXI_AR_STALL={rng.randint(5, 80)}")
            if rng.random() < 0.2:
                plusargs.append(f"+AXI_R_GAP={rng.randint(5, 70)}")
            if rng.random() < 0.2:
                plusargs.append(f"+TLB_REQ_STALL={rng.randint(5, 70)}")
            if rng.random() < 0.2:
                plusargs.append(f"+TLB_JITTER={rng.randint(1, 30)}")
            lines.append(line(index, settings, plusargs))
            index += 1
    return lines


# Corners of the ranges, every kernel at each
def draw_corners(first):
    corners = (
        {"STALL": 0, "RESOLVE": 4, "ITLB_LAT": 1, "L2_LAT": 1},
        {"STALL": 60, "RESOLVE": 30, "ITLB_LAT": 80, "L2_LAT": 80},
        {"STALL": 0, "RESOLVE": 30, "ITLB_LAT": 80, "L2_LAT": 1},
        {"STALL": 60, "RESOLVE": 4, "ITLB_LAT": 1, "L2_LAT": 80},
    )
    index = first
    lines = []
    for number, corner in enumerate(corners):
        for kernel in KERNELS:
            settings = {"PROG": f"sw/{kernel}.c", "SEED": 3000 + index, **corner}
            if number in (1, 3):
                settings["IRQ_EVERY"] = 151 + number * 37
            plusargs = []
            if number in (2, 3):
                plusargs += ["+FOLLOW_EVERY=1", "+FOLLOW_GAP=1"]
            if kernel in ("selfmod", "vm_sv39") and number in (1, 2):
                plusargs.append(f"+FENCE_HOLD={60 if number == 1 else 7}")
            if kernel == "vm_sv39" and number in (0, 3):
                plusargs.append(VM_SFENCE_ASID)
            lines.append(line(index, settings, plusargs))
            index += 1
    return lines


# Stress draws: dense interrupts, follows, late fences, retire holds and walk jitter, with
# selfmod and vm_sv39 drawn three times as often because only they hold fences
def draw_stress(seed, count, first):
    rng = random.Random(seed)
    weights = [1, 1, 1, 1, 1, 1, 1, 3, 3]
    lines = []
    for index in range(first, first + count):
        kernel = rng.choices(KERNELS, weights)[0]
        settings = {
            "PROG": f"sw/{kernel}.c",
            "SEED": rng.randint(1000, 99999),
            "STALL": rng.choice([0, 0, rng.randint(0, 60)]),
            "RESOLVE": rng.choice([4, 5, rng.randint(4, 30), 30]),
            "ITLB_LAT": rng.choice([1, rng.randint(1, 80), 80]),
            "L2_LAT": rng.choice([1, rng.randint(1, 80), 80]),
        }
        plusargs = []
        draw = rng.random()
        if draw < 0.5:
            settings["IRQ_EVERY"] = rng.randint(100, 400)
        elif draw < 0.75:
            settings["IRQ_EVERY"] = rng.randint(400, 3000)
        if rng.random() < 0.5:
            plusargs += [f"+FOLLOW_EVERY={rng.choice([1, 1, 2, 3])}",
                         f"+FOLLOW_GAP={rng.choice([1, 1, 2, 3, 6, 10])}"]
        if kernel in ("selfmod", "vm_sv39") and rng.random() < 0.7:
            plusargs.append(f"+FENCE_HOLD={rng.choice([1, 2, 5, rng.randint(4, 120), 150])}")
            if rng.random() < 0.4:
                plusargs.append(f"+FENCE_HOLD_COUNT={rng.randint(1, 40)}")
        if kernel == "vm_sv39":
            if rng.random() < 0.5:
                plusargs.append(VM_SFENCE_ASID)
            if rng.random() < 0.5:
                plusargs.append(f"+TLB_JITTER={rng.randint(1, 60)}")
            if rng.random() < 0.3:
                plusargs.append(f"+TLB_REQ_STALL={rng.randint(5, 80)}")
        if rng.random() < 0.2:
            hold = rng.randint(20, 150)
            plusargs += [f"+RETIRE_HOLD={hold}", f"+RETIRE_HOLD_EVERY={hold + rng.randint(20, 200)}"]
        if rng.random() < 0.25:
            plusargs.append(f"+AXI_AR_STALL={rng.randint(5, 90)}")
        if rng.random() < 0.25:
            plusargs.append(f"+AXI_R_GAP={rng.randint(5, 80)}")
        lines.append(line(index, settings, plusargs))
    return lines


# Directed programs on new seeds and settings
def draw_cases(seed, rounds, first):
    rng = random.Random(seed)
    index = first
    lines = []
    for _ in range(rounds):
        for case in CASES:
            settings = {
                "PROG": f"dv/tests/cases/{case}.S",
                "SEED": rng.randint(1000, 99999),
                "STALL": rng.randint(0, 60),
                "RESOLVE": rng.randint(4, 30),
                "ITLB_LAT": rng.randint(1, 80),
                "L2_LAT": rng.randint(1, 80),
            }
            plusargs = list(PROGRAM_ARGS.get(case, []))
            if rng.random() < 0.6:
                settings["IRQ_EVERY"] = rng.randint(100, 2000)
            if rng.random() < 0.4:
                plusargs += [f"+FOLLOW_EVERY={rng.randint(1, 4)}", f"+FOLLOW_GAP={rng.randint(1, 5)}"]
            if case in CASE_FENCES and rng.random() < 0.5:
                plusargs.append(f"+FENCE_HOLD={rng.randint(1, 120)}")
            if rng.random() < 0.2:
                plusargs.append(f"+TLB_JITTER={rng.randint(1, 40)}")
            lines.append(line(index, settings, plusargs))
            index += 1
    return lines


# Every pressure at once: interrupts after every branch redirect and every 60 to 200 cycles,
# the slowest back end and bus, and on selfmod and vm_sv39 fences held up to three cycles or long
def draw_extreme(seed, count, first):
    rng = random.Random(seed)
    lines = []
    for index in range(first, first + count):
        kernel = KERNELS[(index - first) % len(KERNELS)]
        settings = {
            "PROG": f"sw/{kernel}.c",
            "SEED": rng.randint(1000, 99999),
            "STALL": rng.choice([0, 60]),
            "RESOLVE": rng.choice([4, 30]),
            "ITLB_LAT": rng.choice([1, 80]),
            "L2_LAT": rng.choice([1, 80]),
            "IRQ_EVERY": rng.randint(60, 200),
        }
        plusargs = ["+FOLLOW_EVERY=1", f"+FOLLOW_GAP={rng.randint(1, 3)}",
                    f"+AXI_AR_STALL={rng.choice([0, 90])}", f"+AXI_R_GAP={rng.choice([0, 80])}"]
        if kernel in ("selfmod", "vm_sv39"):
            plusargs.append(f"+FENCE_HOLD={rng.choice([1, 2, 3, 150])}")
        if kernel == "vm_sv39":
            plusargs += [VM_SFENCE_ASID, f"+TLB_JITTER={rng.randint(1, 60)}",
                         f"+TLB_REQ_STALL={rng.randint(0, 80)}"]
        lines.append(line(index, settings, plusargs))
    return lines


def draw_all():
    return (draw_broad(2026, 1, 1) + draw_broad(2027, 20, 10) + draw_stress(7, 120, 200) +
            draw_corners(500) + draw_cases(11, 2, 700) + draw_extreme(13, 54, 800))


def judge(log_path, status):
    """Verdict, instructions matched, cycles (or the failing cycle) and the first failing line."""
    try:
        with open(log_path, errors="replace") as f:
            lines = f.read().splitlines()
    except OSError:
        return "FAIL", "", "", "no log"
    matched = cycles = ""
    passed = False
    history = 0
    fault_pass = False
    compared = mismatched = None
    for text in lines:
        found = RE_PASS.match(text)
        if found:
            passed = True
            matched, cycles = found.group(1), found.group(2)
            history_found = RE_HIST.search(text)
            history = int(history_found.group(1)) if history_found else 0
        elif text.startswith("tb_ifu: PASS") and "expected fault" in text:
            passed = fault_pass = True
        found = RE_PRED.match(text)
        if found:
            compared, mismatched = int(found.group(1)), int(found.group(2))
    first = next((text for text in lines if RE_FIRST.match(text)), "")
    if status != 0 or not passed:
        found = RE_CYCLE.search(first)
        return "FAIL", "", found.group(1) if found else "", first or f"exit {status}, no PASS line"
    if compared is None:
        return "FAIL", matched, cycles, "no PRED line"
    if compared == 0 or mismatched != 0:
        return "FAIL", matched, cycles, f"reference model compared {compared}, mismatched {mismatched}"
    if history == 0 and not fault_pass:
        return "FAIL", matched, cycles, "no history check"
    return "PASS", matched, cycles, f"{compared} lookups compared"


def run_one(name, arguments, build, timeout):
    command = f"make --no-print-directory run BUILD={build} RUN_NAME={name} {arguments}"
    log_path = os.path.join(build, "tb", name + ".log")
    make_log = os.path.join(build, "sweep", name + ".make.log")
    start = time.time()
    with open(make_log, "w") as out:
        proc = subprocess.Popen(["bash", "-c", command], stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            status = proc.wait(timeout=timeout)
            result = judge(log_path, status)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            result = ("UNFINISHED", "", "", f"no result within {timeout} s")
    return name, command, result, time.time() - start


def run(args):
    out = os.path.join(args.build, "sweep")
    os.makedirs(out, exist_ok=True)
    table = os.path.join(out, "table.tsv")
    done = set()
    if os.path.exists(table):
        with open(table) as f:
            done = {text.split("\t")[0] for text in f}
    todo = []
    with open(args.runs) as f:
        for text in f:
            text = text.rstrip("\n")
            if text and not text.startswith("#") and text.split("\t")[0] not in done:
                todo.append(text.split("\t", 1))
    with open(table, "a") as summary, concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_one, name, arguments, args.build, args.timeout)
                for name, arguments in todo]
        for job in concurrent.futures.as_completed(jobs):
            name, command, (verdict, matched, cycles, note), seconds = job.result()
            row = "\t".join([name, command, verdict, matched, cycles, f"{seconds:.0f}", note])
            print(row, flush=True)
            summary.write(row + "\n")
            summary.flush()
    return report(table)


def report(table):
    runs = passed = matched = 0
    failures = []
    with open(table) as f:
        for text in f:
            fields = text.rstrip("\n").split("\t")
            runs += 1
            if fields[2] == "PASS":
                passed += 1
                matched += int(fields[3] or 0)
            else:
                failures.append(fields)
    print(f"{passed} of {runs} runs passed, {matched} instructions matched in the runs that passed")
    for fields in failures:
        print(f"{fields[2]} {fields[0]}: {fields[1]}\n  {fields[6]}")
    return 1 if failures or runs == 0 else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="step", required=True)
    sub.add_parser("draw", help="print every run as its name and make arguments")
    run_parser = sub.add_parser("run", help="run the listed runs not yet in the table")
    run_parser.add_argument("runs")
    run_parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    run_parser.add_argument("--jobs", type=int, default=1)
    run_parser.add_argument("--timeout", type=int, default=3000, help="seconds per run")
    report_parser = sub.add_parser("report", help="sum up a table")
    report_parser.add_argument("table")
    args = parser.parse_args()
    if args.step == "draw":
        print("\n".join(draw_all()))
        return 0
    if args.step == "report":
        return report(args.table)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
