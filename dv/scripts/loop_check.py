#!/usr/bin/env python3
"""Branch layout and trip counts of the counted-loop kernels."""

import argparse
import re
import subprocess
import sys

OBJDUMP = "riscv64-unknown-elf-objdump"
RE_INSN = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]{4}|[0-9a-f]{8})\s+(\S+)\s*(\S*)")
RE_SYMBOL = re.compile(r"^([0-9a-f]{16}) <([^>]+)>:$")
RE_I = re.compile(r"^I ([0-9a-f]{16}) ([0-9a-f]{4}|[0-9a-f]{8}) [MSU]$")


class LoopError(Exception):
    pass


class Edge:
    def __init__(self, text):
        fields = text.split(":")
        if len(fields) not in (3, 4):
            raise LoopError(f"edge {text!r} is not PC:MNEMONIC:TARGET[:TRIPS]")
        self.pc = int(fields[0], 16)
        self.mnemonic = fields[1]
        self.target = int(fields[2], 16)
        self.trips = int(fields[3]) if len(fields) == 4 else None
        self.size = 2 if self.mnemonic.startswith("c.") else 4

    def __str__(self):
        return f"{self.mnemonic} at {self.pc:#x}"


def read_spec(path):
    """Edges, never-taken branches and passes from the loop_check lines of a generated program."""
    spec = {}
    with open(path) as f:
        for line in f:
            match = re.match(r"^// loop_check (\w+) (.*)$", line)
            if match:
                spec[match.group(1)] = match.group(2).strip()
    for key in ("edges", "passes", "warm_passes"):
        if key not in spec:
            raise LoopError(f"{path}: no loop_check {key} line")
    return spec


def apply_spec(args):
    if not args.spec:
        return
    spec = read_spec(args.spec)
    args.edges = (args.edges or []) + [spec["edges"]]
    if "not_taken" in spec:
        args.not_taken = (args.not_taken or []) + [spec["not_taken"]]
    if hasattr(args, "passes"):
        args.passes = int(spec["passes"])
        args.warm_passes = int(spec["warm_passes"])


def parse_edges(texts):
    edges = [Edge(text) for item in texts or [] for text in item.split()]
    if not edges:
        raise LoopError("no edges given")
    return sorted(edges, key=lambda edge: edge.pc)


def parse_not_taken(texts, edges):
    """Conditional branches that must never be taken, each jumping past its fall-through."""
    branches = [Edge(text) for item in texts or [] for text in item.split()]
    loops = {edge.pc for edge in edges}
    for branch in branches:
        if branch.trips is not None or not branch.mnemonic.startswith(("b", "c.b")):
            raise LoopError(f"not-taken {branch} must be PC:MNEMONIC:TARGET of a conditional branch")
        if branch.target <= branch.pc + branch.size:
            raise LoopError(f"not-taken {branch} must jump forward past its fall-through")
        if branch.pc in loops:
            raise LoopError(f"not-taken {branch} is also listed as an edge")
    return sorted(branches, key=lambda branch: branch.pc)


def executions_per_pass(pc, edges):
    count = 1
    for edge in edges:
        if edge.trips and edge.target <= pc < edge.pc:
            count *= edge.trips
    return count


def is_control(mnemonic):
    return mnemonic.startswith(("b", "c.b", "j", "c.j"))


def check_layout(args):
    apply_spec(args)
    edges = parse_edges(args.edges)
    branches = parse_not_taken(args.not_taken, edges)
    want = {edge.pc: edge for edge in edges + branches}
    low = int(args.base, 16)
    high = edges[-1].pc + edges[-1].size
    dump = subprocess.run([OBJDUMP, "-d", "-M", "no-aliases", args.elf], capture_output=True, text=True)
    if dump.returncode != 0:
        raise LoopError(f"{OBJDUMP} failed on {args.elf}: {dump.stderr.strip()}")

    top = None
    found = set()
    problems = []
    for line in dump.stdout.splitlines():
        match = RE_SYMBOL.match(line)
        if match and match.group(2) == args.top:
            top = int(match.group(1), 16)
            continue
        match = RE_INSN.match(line)
        if not match:
            continue
        pc = int(match.group(1), 16)
        if pc < low or pc >= high:
            continue
        mnemonic = match.group(3)
        if pc in want and (len(match.group(2)) == 4) != (want[pc].size == 2):
            problems.append(f"{pc:x} holds a {len(match.group(2)) * 4}-bit {mnemonic}, not {want[pc].mnemonic}")
        if not is_control(mnemonic):
            if pc in want:
                problems.append(f"{pc:x} holds {mnemonic}, not {want[pc].mnemonic}")
            continue
        target = match.group(4).split(",")[-1]
        edge = want.get(pc)
        if edge is None or edge.mnemonic != mnemonic or not re.fullmatch(r"[0-9a-f]+", target) \
                or int(target, 16) != edge.target:
            problems.append(f"{pc:x} holds {mnemonic} {match.group(4)}")
            continue
        found.add(pc)

    if top != low:
        problems.append(f"{args.top} at {top:#x}, not {low:#x}" if top is not None else f"no symbol {args.top}")
    for pc in sorted(set(want) - found):
        problems.append(f"{pc:x}: {want[pc].mnemonic} to {want[pc].target:x} missing")
    if problems:
        raise LoopError(f"{args.elf}: " + "; ".join(problems))
    print(f"{args.elf}: {len(edges)} branches and jumps from {low:#x} as listed"
          + (f", and {len(branches)} never-taken branches" if branches else ""))


def runs_per_pass(edge, edges):
    count = 1
    for outer in edges:
        if outer is not edge and outer.trips and outer.target <= edge.target and outer.pc > edge.pc:
            count *= outer.trips
    return count


def check_trips(args):
    apply_spec(args)
    edges = parse_edges(args.edges)
    branches = {branch.pc: branch for branch in parse_not_taken(args.not_taken, edges)}
    per_pass = {pc: executions_per_pass(pc, edges) for pc in branches}
    executed = {pc: 0 for pc in branches}
    loops = {edge.pc: edge for edge in edges if edge.trips}
    wraps = [edge for edge in edges if not edge.trips]
    taken = {pc: 0 for pc in loops}
    runs = {pc: 0 for pc in loops}
    wrap_count = 0
    problems = []
    instructions = 0
    warmup = None

    pending = None
    with open(args.trace) as trace:
        for number, line in enumerate(trace, 1):
            match = RE_I.match(line)
            if not match:
                continue
            pc = int(match.group(1), 16)
            instructions += 1
            if pending in branches:
                if pc != pending + branches[pending].size:
                    problems.append(f"{args.trace}:{number}: never-taken {branches[pending]} followed by {pc:#x}")
                pending = None
            if pending is not None:
                edge = loops[pending]
                if pc == edge.target:
                    taken[pending] += 1
                elif pc == edge.pc + edge.size:
                    if taken[pending] != edge.trips - 1:
                        problems.append(f"{args.trace}:{number}: {edge} fell through after "
                                        f"{taken[pending] + 1} trips, not {edge.trips}")
                    taken[pending] = 0
                    runs[pending] += 1
                else:
                    problems.append(f"{args.trace}:{number}: {edge} followed by {pc:#x}")
                pending = None
            if pc in loops:
                pending = pc
            elif pc in branches:
                pending = pc
                executed[pc] += 1
            elif any(pc == wrap.pc for wrap in wraps):
                wrap_count += 1
                if wrap_count == args.warm_passes:
                    warmup = instructions
                # The run ends in the first loop after the last wrap, so only whole passes are counted
                for branch_pc, count in executed.items():
                    if count != per_pass[branch_pc]:
                        problems.append(f"{args.trace}:{number}: {branches[branch_pc]} ran {count} times in "
                                        f"pass {wrap_count}, not {per_pass[branch_pc]}")
                    executed[branch_pc] = 0
            if len(problems) > 20:
                break

    for pc, edge in loops.items():
        if taken[pc]:
            problems.append(f"{edge}: the trace ends inside a run, after {taken[pc]} taken")
        expected = wrap_count * runs_per_pass(edge, edges)
        if runs[pc] != expected:
            problems.append(f"{edge}: {runs[pc]} runs, not {expected} over {wrap_count} passes")
    if args.passes is not None and wrap_count != args.passes:
        problems.append(f"{wrap_count} passes, not {args.passes}")
    if wrap_count == 0:
        problems.append("no pass completed")
    if args.warm_passes is not None and warmup is None:
        problems.append(f"fewer than {args.warm_passes} passes to warm up over")
    if problems:
        raise LoopError("\n".join(problems))
    print(f"{args.trace}: {wrap_count} passes, every loop at its trip count"
          + (f", {len(branches)} branches never taken" if branches else ""))
    if args.warmup_out:
        with open(args.warmup_out, "w") as out:
            out.write(f"{warmup}\n")
        print(f"{args.trace}: warm-up of {warmup} instructions, the start-up code and {args.warm_passes} passes")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    layout = commands.add_parser("layout", help="refuse an image whose branches and jumps differ from the list")
    layout.add_argument("elf")
    layout.add_argument("--top", required=True, help="symbol of the first loop")
    layout.add_argument("--base", default="80010000", help="address of that symbol, hex")
    layout.add_argument("--edges", action="append",
                        help="PC:MNEMONIC:TARGET[:TRIPS] in hex, space-separated, trips omitted on the wrap jump")
    layout.add_argument("--not-taken", action="append", help="PC:MNEMONIC:TARGET of branches never taken")
    layout.add_argument("--spec", help="generated program whose loop_check lines give the edges")
    trips = commands.add_parser("trips", help="check every loop's trip count on a golden trace")
    trips.add_argument("trace")
    trips.add_argument("--edges", action="append")
    trips.add_argument("--not-taken", action="append")
    trips.add_argument("--spec", help="generated program whose loop_check lines give edges and passes")
    trips.add_argument("--passes", type=int, help="passes the trace must hold")
    trips.add_argument("--warm-passes", type=int, help="passes in the warm-up")
    trips.add_argument("--warmup-out", help="file for the warm-up instruction count, start-up code included")
    args = parser.parse_args()
    try:
        {"layout": check_layout, "trips": check_trips}[args.command](args)
    except LoopError as error:
        sys.exit(f"loop_check.py: {error}")


if __name__ == "__main__":
    main()
