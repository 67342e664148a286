#!/usr/bin/env python3
"""Print the first step at which each deep FTQ cover case occurs in SymbiYosys cover traces.

Usage: cover_steps.py TRACE.vcd...  (for example build/formal/ftq_cover_wrap/engine_0/trace1.vcd)
"""
import sys

CASES = ["full", "write_wrap", "fetch_wrap", "oldest_wrap", "retire_wrap", "head_wrap", "full_across"]
STEP_TIME = 10


def first_steps(path):
    code = None
    time = 0
    first = {}
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$var" and len(words) > 4 and words[4] == "deep_now":
                code = words[3]
            elif line.startswith("#"):
                time = int(line[1:])
            elif len(words) == 2 and words[0].startswith("b") and words[1] == code and time > 0:
                # Step 0 is the reset cycle, where the checker's registers are not yet set
                bits = words[0][1:].zfill(len(CASES))
                for index, case in enumerate(CASES):
                    if bits[-1 - index] == "1" and case not in first:
                        first[case] = time // STEP_TIME
    if code is None:
        sys.exit(f"{path}: no deep_now signal")
    return first


for trace in sys.argv[1:]:
    steps = first_steps(trace)
    print(trace, " ".join(f"{case}={steps[case]}" for case in CASES if case in steps))
