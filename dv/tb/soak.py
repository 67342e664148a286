#!/usr/bin/env python3
"""Top-level runs on random seeds and settings, each judged by its own log."""

import argparse
import concurrent.futures
import os
import random
import re
import subprocess
import sys
import time

KERNELS = ("loops", "loops_bits", "straight", "interp", "recurse", "ptrchase", "sort", "selfmod", "vm_sv39")
CASES = ("traps", "callret", "straddle", "straddle_itlb", "false_half", "two_exits", "jump_to_call",
         "irq_empty", "fence_stale", "sfence_walk", "rlast_squash", "synonym", "redirect_meet",
         "redirect_meet_dec", "pair_callret", "pair_bank", "pair_mix", "sel_phase", "multi_hit",
         "parity_fence", "parity_fence_cycle", "sfence_ops")
FAULT_CASES = ("sv39_top", "sv39_top_straddle", "bare_high", "bare_high_alias", "pmp_straddle")
# Drawn only with --more-cases, so that the default draws of a seed stay as they were
MORE_CASES = ("restart_pairs", "dispatch_pairs", "counted_loops", "sfence_spare", "fectl_mid")

# Programs that turn on Sv39, so flips need +PARITY_SV39 to go on after the satp write
SV39 = ("vm_sv39", "sv39_top", "sv39_top_straddle", "sfence_walk", "straddle_itlb",
        "pmp_straddle", "synonym", "sfence_ops")
# Programs with fence.i or sfence.vma, for the late-fence setting
FENCES = ("selfmod", "vm_sv39", "fence_stale", "sfence_walk", "parity_fence", "parity_fence_cycle",
          "false_half", "jump_to_call", "redirect_meet_dec", "synonym", "sfence_ops", "sfence_spare")
# Plusargs a program always needs
PROGRAM_ARGS = {"sfence_ops": ["+SFENCE_RS1=40601000", "+SFENCE_RS2=5"],
                "sfence_spare": ["+SFENCE_RS1=40602000", "+SFENCE_RS2=6"]}
# vm_sv39's only sfence.vma register operand holds ASID 6, so the back end may name it
OPTIONAL_ARGS = {"vm_sv39": ["+SFENCE_RS2=6"]}

RE_PASS = re.compile(r"^tb_ifu: PASS ")
RE_PRED = re.compile(r"^tb_ifu: PRED (\d+) lookups compared with the reference model, (\d+) mismatched")
RE_HIST = re.compile(r"(\d+) history checks")
RE_FIRST = re.compile(r"^(tb_ifu: FAIL|ERROR|FATAL|%Error|Error)")


def program_path(name):
    return f"sw/{name}.c" if name in KERNELS else f"dv/tests/cases/{name}.S"


def draw(rng, index, programs):
    prog = rng.choice(programs)
    fault = prog in FAULT_CASES
    seed = rng.randint(1, 99999)
    settings = {
        "PROG": program_path(prog),
        "SEED": seed,
        "STALL": rng.choice((0, 0, 5, 10, 25, 50, 75)),
        "RESOLVE": rng.choice((1, 2, 3, 5, 8, 14, 20, 40)),
        "ITLB_LAT": rng.choice((1, 5, 10, 30, 60)),
        "L2_LAT": rng.choice((1, 3, 10, 20, 60, 150)),
        "IRQ_EVERY": 0,
    }
    plusargs = list(PROGRAM_ARGS.get(prog, []))

    # Interrupts after a delivered fault would be checked as instructions after it
    if not fault and rng.random() < 0.4:
        settings["IRQ_EVERY"] = rng.choice((251, 503, 997, 1499))

    # Slave-side backpressure on the refill and L2 TLB ports
    if rng.random() < 0.3:
        plusargs.append(f"+AXI_AR_STALL={rng.choice((10, 50, 90))}")
    if rng.random() < 0.3:
        plusargs.append(f"+AXI_R_GAP={rng.choice((10, 50, 80))}")
    if rng.random() < 0.3:
        plusargs.append(f"+TLB_REQ_STALL={rng.choice((20, 60))}")
    if rng.random() < 0.3:
        plusargs.append(f"+TLB_JITTER={rng.choice((3, 20))}")

    if not fault and rng.random() < 0.25:
        plusargs += [f"+PARITY_EVERY={rng.choice((50, 100, 300))}", f"+PARITY_SEED={seed}",
                     "+PARITY_MIN=1"]
        if prog in SV39:
            plusargs.append("+PARITY_SV39")

    if rng.random() < 0.15:
        settings["RANDOM_INIT_MODULE"] = "lk_ifu"

    # fectl written in the first cycle after reset: predictor, L0, dual-block or prefetch off
    if rng.random() < 0.2:
        fectl = rng.choice((1, 2, 4, 8, 6, 14))
        plusargs += ["+RESET_CSR_ADDR=7c0", f"+RESET_CSR_DATA={fectl:x}"]
        if fectl & 1 and prog in KERNELS:
            plusargs.append("+EXPECT_PRED_OFF")

    if rng.random() < 0.15:
        plusargs.append("+SYNC_RLAST")
    if rng.random() < 0.1:
        plusargs += ["+RETIRE_HOLD=150", "+RETIRE_HOLD_EVERY=200"]
    if prog in FENCES and rng.random() < 0.25:
        plusargs.append(f"+FENCE_HOLD={rng.choice((40, 100))}")
    if not fault and rng.random() < 0.1:
        plusargs += [f"+RESET_AT={rng.randint(300, 3000)}", "+BOOT_REDIRECT", "+BOOT_PC=80070100"]

    settings["RUN_ARGS"] = " ".join(plusargs)
    settings["RUN_NAME"] = f"soak_{index:04d}"
    return settings


# Each setting uniform over its range, with interrupts after branch redirects and late fences
# counted out
def draw_ranges(rng, index, programs):
    prog = rng.choice(programs)
    fault = prog in FAULT_CASES
    seed = rng.randint(1, 99999)
    settings = {
        "PROG": program_path(prog),
        "SEED": seed,
        "STALL": rng.randint(0, 60),
        "RESOLVE": rng.randint(4, 30),
        "ITLB_LAT": rng.randint(1, 80),
        "L2_LAT": rng.randint(1, 80),
        "IRQ_EVERY": 0,
    }
    plusargs = list(PROGRAM_ARGS.get(prog, []))
    if not fault and rng.random() < 0.6:
        settings["IRQ_EVERY"] = rng.randint(100, 2500)
    if not fault and rng.random() < 0.4:
        plusargs += [f"+FOLLOW_EVERY={rng.randint(1, 6)}", f"+FOLLOW_GAP={rng.randint(1, 10)}"]
    if prog in FENCES and rng.random() < 0.5:
        plusargs.append(f"+FENCE_HOLD={rng.choice((1, 2, 3, rng.randint(4, 150)))}")
        if rng.random() < 0.4:
            plusargs.append(f"+FENCE_HOLD_COUNT={rng.randint(1, 40)}")
    if rng.random() < 0.5:
        plusargs += OPTIONAL_ARGS.get(prog, [])
    if rng.random() < 0.2:
        hold = rng.randint(20, 150)
        plusargs += [f"+RETIRE_HOLD={hold}", f"+RETIRE_HOLD_EVERY={hold + rng.randint(20, 200)}"]
    if rng.random() < 0.2:
        plusargs.append(f"+AXI_AR_STALL={rng.randint(5, 90)}")
    if rng.random() < 0.2:
        plusargs.append(f"+AXI_R_GAP={rng.randint(5, 80)}")
    if rng.random() < 0.2:
        plusargs.append(f"+TLB_REQ_STALL={rng.randint(5, 80)}")
    if rng.random() < 0.2:
        plusargs.append(f"+TLB_JITTER={rng.randint(1, 60)}")
    settings["RUN_ARGS"] = " ".join(plusargs)
    settings["RUN_NAME"] = f"soak_ranges_{index:04d}"
    return settings


# Every pressure at once: interrupts every 60 to 200 cycles and after every branch redirect,
# each latency and stall at an end of its range, and fences held one to three cycles or long.
# A handler round trip with a slow resolve and refill can outlast 60 cycles, so the timer
# counts from the handler's mret and waits for a retired instruction (+IRQ_PROGRESS).
def draw_extreme(rng, index, programs):
    prog = rng.choice(programs)
    fault = prog in FAULT_CASES
    seed = rng.randint(1, 99999)
    settings = {
        "PROG": program_path(prog),
        "SEED": seed,
        "STALL": rng.choice((0, 60)),
        "RESOLVE": rng.choice((4, 30)),
        "ITLB_LAT": rng.choice((1, 80)),
        "L2_LAT": rng.choice((1, 80)),
        "IRQ_EVERY": 0 if fault else rng.randint(60, 200),
    }
    plusargs = list(PROGRAM_ARGS.get(prog, [])) + OPTIONAL_ARGS.get(prog, [])
    if not fault:
        plusargs += ["+FOLLOW_EVERY=1", f"+FOLLOW_GAP={rng.randint(1, 3)}", "+IRQ_PROGRESS"]
    plusargs += [f"+AXI_AR_STALL={rng.choice((0, 90))}", f"+AXI_R_GAP={rng.choice((0, 80))}"]
    if prog in FENCES:
        plusargs.append(f"+FENCE_HOLD={rng.choice((1, 2, 3, 150))}")
    if prog in SV39:
        plusargs += [f"+TLB_JITTER={rng.randint(1, 60)}", f"+TLB_REQ_STALL={rng.randint(0, 80)}"]
    settings["RUN_ARGS"] = " ".join(plusargs)
    settings["RUN_NAME"] = f"soak_extreme_{index:04d}"
    return settings


DRAWS = {"soak": draw, "ranges": draw_ranges, "extreme": draw_extreme}


def command(settings, build, extra):
    args = ["make", "--no-print-directory", "run", f"BUILD={build}", "MAX_CYCLES=1000000"]
    args += [f"{key}={value}" for key, value in settings.items()]
    return args + extra


def judge(log_path, status):
    """A run counts only when it passed and the reference model and history checks ran."""
    try:
        with open(log_path, errors="replace") as f:
            lines = f.read().splitlines()
    except OSError:
        return "FAIL", "no log"
    passed = any(RE_PASS.match(line) for line in lines)
    compared = mismatched = None
    history = 0
    for line in lines:
        match = RE_PRED.match(line)
        if match:
            compared, mismatched = int(match.group(1)), int(match.group(2))
        if RE_PASS.match(line):
            found = RE_HIST.search(line)
            history = int(found.group(1)) if found else 0
    first = next((line for line in lines if RE_FIRST.match(line)), "")
    fault_pass = any("expected fault at" in line for line in lines if RE_PASS.match(line))
    if status != 0 or not passed:
        return "FAIL", first or f"exit {status} and no PASS line"
    if compared is None:
        return "FAIL", "no PRED line"
    if compared == 0 or mismatched != 0:
        return "FAIL", f"reference model compared {compared}, mismatched {mismatched}"
    if history == 0 and not fault_pass:
        return "FAIL", "no history check"
    return "PASS", f"{compared} lookups, {history} history checks"


def run_one(settings, build, extra, timeout):
    log_path = os.path.join(build, "tb", settings["RUN_NAME"] + ".log")
    start = time.time()
    try:
        proc = subprocess.run(command(settings, build, extra), stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=timeout, check=False)
        status = proc.returncode
    except subprocess.TimeoutExpired:
        return settings, "FAIL", f"no result within {timeout} s", time.time() - start
    verdict, note = judge(log_path, status)
    return settings, verdict, note, time.time() - start


def describe(settings):
    keys = ("PROG", "SEED", "STALL", "RESOLVE", "ITLB_LAT", "L2_LAT", "IRQ_EVERY",
            "RANDOM_INIT_MODULE")
    text = " ".join(f"{key}={settings[key]}" for key in keys if key in settings)
    if settings.get("RUN_ARGS"):
        text += f" RUN_ARGS=\"{settings['RUN_ARGS']}\""
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--runs", type=int, default=40)
    parser.add_argument("--first", type=int, default=0, help="index of the first run")
    parser.add_argument("--seed", type=int, default=1, help="seed of the settings drawn")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--make-arg", action="append", default=[],
                        help="extra NAME=VALUE for every make call")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--programs", default="", help="comma-separated subset")
    parser.add_argument("--draw", choices=sorted(DRAWS), default="soak",
                        help="soak: the settings above; ranges: each setting over its range; "
                        "extreme: every pressure at once")
    parser.add_argument("--more-cases", action="store_true",
                        help="also draw " + ", ".join(MORE_CASES))
    args = parser.parse_args()

    programs = list(KERNELS + CASES + FAULT_CASES)
    if args.more_cases:
        programs += MORE_CASES
    if args.programs:
        programs = args.programs.split(",")
    rng = random.Random(args.seed)
    drawn = [DRAWS[args.draw](rng, index, programs) for index in range(args.first + args.runs)]
    drawn = drawn[args.first:]

    out = os.path.join(args.build, "soak")
    os.makedirs(out, exist_ok=True)
    tag = "" if args.draw == "soak" else f"{args.draw}_"
    summary = os.path.join(out, f"summary_{tag}s{args.seed}.tsv")
    failures = 0
    with open(summary, "a") as table, concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_one, settings, args.build, args.make_arg, args.timeout)
                for settings in drawn]
        for job in concurrent.futures.as_completed(jobs):
            settings, verdict, note, seconds = job.result()
            failures += verdict != "PASS"
            line = f"{settings['RUN_NAME']}\t{verdict}\t{seconds:.0f}\t{describe(settings)}\t{note}"
            print(line, flush=True)
            table.write(line + "\n")
            table.flush()
    print(f"{len(drawn) - failures} of {len(drawn)} runs passed, summary in {summary}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
