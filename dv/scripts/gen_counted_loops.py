#!/usr/bin/env python3
"""Dense counted-loop kernels of the class of kernel A, for make loopset."""

import argparse
import math
import os
import random

BASE = 0x80010000
PAIRS = 4
OUTER_TRIPS = 3
# Instructions of an inner loop, its back edge included
LOOP_SIZES = (6, 16)
TRIPS = (8, 40)
LOAD_FAULT = 5
# Never-taken branches an inner loop may hold. Each must have another instruction after it, and
# the smallest loop has five besides its back edge.
MAX_CONDS = LOOP_SIZES[0] - 1

# Warm-up and measured passes. The warm-up is the start-up code and the whole passes that come
# closest to 30,000 cycles at 7 instructions a cycle, the warm-up rate of counted_slots.S
# (210,878 instructions in 29,807 cycles). The measured passes hold at least 128,000
# instructions, which an eight-wide front end cannot take in fewer than 16,000 cycles.
WARMUP_CYCLES = 30000
WARMUP_RATE = 7.0
MEASURED_CYCLES = 16000
MAX_RATE = 8

# Inner counters sit in x8-x15 so that any inner back edge can be a c.bnez. t0 counts the
# passes down to the fault and t1 holds the load address.
INNER = ("s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5")
OUTER = ("t3", "t4", "t5", "t6")
PASS_COUNTER = "t0"
ADDRESS = "t1"
FILLERS = ("s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11")
SOURCES = FILLERS + INNER + OUTER


class Insn:
    def __init__(self, role, sizes, text2=None, text4=None):
        self.role = role
        self.sizes = sizes
        self.text2 = text2
        self.text4 = text4
        self.size = sizes[0] if len(sizes) == 1 else None

    def text(self):
        return self.text2 if self.size == 2 else f"wide {self.text4}"


def decrement(register):
    return Insn("count", (2, 4), f"c.addi {register}, -1", f"addi {register}, {register}, -1")


def load(register, value):
    sizes = (2, 4) if -32 <= value <= 31 else (4,)
    return Insn("count", sizes, f"c.li {register}, {value}", f"addi {register}, zero, {value}")


def fault_sequence():
    return [
        decrement(PASS_COUNTER),
        Insn("fault", (4,), None, f"srli {ADDRESS}, {PASS_COUNTER}, 44"),
        Insn("fault", (2, 4), f"c.slli {ADDRESS}, 32", f"slli {ADDRESS}, {ADDRESS}, 32"),
        Insn("fault", (2, 4), f"c.add {ADDRESS}, sp", f"add {ADDRESS}, {ADDRESS}, sp"),
        Insn("load", (4,), None, f"ld {ADDRESS}, 0({ADDRESS})"),
    ]


def filler(rng):
    rd = rng.choice(FILLERS)
    rs1 = rng.choice(SOURCES)
    rs2 = rng.choice([register for register in SOURCES if register != rd])
    text2 = rng.choice([
        f"c.add {rd}, {rs2}",
        f"c.mv {rd}, {rs2}",
        f"c.addi {rd}, {rng.choice([value for value in range(-32, 32) if value])}",
        f"c.slli {rd}, {rng.randint(1, 63)}",
        f"c.li {rd}, {rng.randint(-32, 31)}",
    ])
    text4 = rng.choice([
        f"{rng.choice(('add', 'sub', 'xor', 'or', 'and'))} {rd}, {rs1}, {rs2}",
        f"{rng.choice(('addi', 'xori', 'ori', 'andi'))} {rd}, {rs1}, {rng.randint(-2048, 2047)}",
        f"{rng.choice(('slli', 'srli', 'srai'))} {rd}, {rs1}, {rng.randint(1, 63)}",
    ])
    return Insn("filler", (2, 4), text2, text4)


class NotTaken(Insn):
    """Forward conditional branch that is never taken. Its target and text are set after sizing."""

    def __init__(self, forms):
        super().__init__("cond", (2, 4))
        self.forms = forms
        self.skip = None
        self.pc = None
        self.target = None
        self.mnemonic = None

    def aim(self, pc, target):
        self.pc = pc
        self.target = target
        self.mnemonic = self.forms[0 if self.size == 2 else 1].split()[0]
        self.text2 = f"{self.forms[0]}, .+{target - pc}"
        self.text4 = f"{self.forms[1]}, .+{target - pc}"


def not_taken(pair, rng):
    """A never-taken branch for a loop of the pair, on a counter of another pair or on zero."""
    nonzero = [INNER[2 * other] for other in range(PAIRS) if other != pair]
    zero = [INNER[2 * other + 1] for other in range(pair)]
    if zero and rng.random() < 0.5:
        register = rng.choice(zero)
        forms = (f"c.bnez {register}", f"bne {register}, zero")
    else:
        register = rng.choice(nonzero)
        forms = (f"c.beqz {register}", f"beq {register}, zero")
    if rng.random() < 0.5:
        forms = (forms[0], "bne zero, zero")
    return NotTaken(forms)


def add_not_taken(rng, body, pair, conds):
    """Insert conds never-taken branches, one in each stretch of the body, each with an instruction
    after it, and pick each one's target two to four instructions ahead."""
    points = [rng.randrange(stretch * len(body) // conds, (stretch + 1) * len(body) // conds)
              for stretch in range(conds)]
    for point in reversed(points):
        body.insert(point, not_taken(pair, rng))
    for at, insn in enumerate(body):
        if insn.role == "cond":
            insn.skip = rng.randint(2, min(4, len(body) - at))
    return body


def place(rng, required, count, ordered=()):
    """Body of count instructions: required ones at random places, the ordered run in its order."""
    body = [None] * count
    slots = sorted(rng.sample(range(count), len(required) + len(ordered)))
    rng.shuffle(slots)
    free = slots[:len(required)]
    for slot, insn in zip(free, required):
        body[slot] = insn
    for slot, insn in zip(sorted(slots[len(required):]), ordered):
        body[slot] = insn
    return body


class Loop:
    def __init__(self, name, counter, trips, body):
        self.name = name
        self.counter = counter
        self.trips = trips
        self.body = body
        self.edge = None
        self.start = None
        self.edge_pc = None


def make_kernel(rng, conds):
    trips = [[rng.randint(*TRIPS) for _ in range(2)] for _ in range(PAIRS)]
    # The first loop also holds the five-instruction fault run, so it has at least nine, and every
    # loop makes room for its never-taken branches
    sizes = [[rng.randint(LOOP_SIZES[0] + (3 if pair == 0 and inner == 0 else 0) + conds, LOOP_SIZES[1])
              for inner in range(2)] for pair in range(PAIRS)]
    loops = []
    for pair in range(PAIRS):
        first = INNER[2 * pair]
        second = INNER[2 * pair + 1]
        previous = (pair - 1) % PAIRS
        reload = load(OUTER[previous], OUTER_TRIPS * trips[previous][0])
        reload_in_first = pair != 0 and rng.random() < 0.5
        required = [[decrement(first), decrement(OUTER[pair]), load(second, trips[pair][1])],
                    [decrement(second), load(first, trips[pair][0])]]
        required[0 if reload_in_first else 1].append(reload)
        for inner in range(2):
            ordered = fault_sequence() if pair == 0 and inner == 0 else ()
            body = place(rng, required[inner], sizes[pair][inner] - 1 - conds, ordered)
            body = [insn if insn is not None else filler(rng) for insn in body]
            if conds:
                body = add_not_taken(rng, body, pair, conds)
            loops.append(Loop(f"{'abcd'[pair]}{inner + 1}", INNER[2 * pair + inner],
                              trips[pair][inner], body))

    # Sizes: forced ones first, then about half of all instructions compressed
    edges = [Insn("edge", (2, 4)) for _ in loops]
    free = [insn for loop in loops for insn in loop.body if insn.size is None] + edges
    fixed = [insn for loop in loops for insn in loop.body if insn.size is not None]
    total = len(free) + len(fixed) + PAIRS + 1
    wanted = total / 2 - sum(1 for insn in fixed if insn.size == 2)
    share = min(1.0, max(0.0, wanted / len(free)))
    for insn in free:
        insn.size = 2 if rng.random() < share else 4
    for loop, edge in zip(loops, edges):
        loop.edge = "c.bnez" if edge.size == 2 else "bne"

    # Addresses
    pc = BASE
    outer_pcs = []
    for index, loop in enumerate(loops):
        loop.start = pc
        pc += sum(insn.size for insn in loop.body)
        loop.edge_pc = pc
        pc += 2 if loop.edge == "c.bnez" else 4
        if index % 2:
            outer_pcs.append(pc)
            pc += 4
    wrap_pc = pc

    # Not-taken targets
    for loop in loops:
        offsets = [0]
        for insn in loop.body:
            offsets.append(offsets[-1] + insn.size)
        for at, insn in enumerate(loop.body):
            if insn.role == "cond":
                insn.aim(loop.start + offsets[at], loop.start + offsets[at + insn.skip])
    return loops, outer_pcs, wrap_pc, trips


def pass_length(loops):
    length = 1
    for pair in range(PAIRS):
        first, second = loops[2 * pair], loops[2 * pair + 1]
        length += OUTER_TRIPS * (first.trips * (len(first.body) + 1) + second.trips * (len(second.body) + 1) + 1)
    return length


def write_kernel(path, name, seed, conds, index, rng):
    loops, outer_pcs, wrap_pc, trips = make_kernel(rng, conds)
    length = pass_length(loops)
    warm_passes = max(1, round(WARMUP_CYCLES * WARMUP_RATE / length))
    passes = warm_passes + math.ceil(MEASURED_CYCLES * MAX_RATE / length) + 1

    edges = []
    for pair in range(PAIRS):
        for loop in loops[2 * pair:2 * pair + 2]:
            edges.append(f"{loop.edge_pc:x}:{loop.edge}:{loop.start:x}:{loop.trips}")
        edges.append(f"{outer_pcs[pair]:x}:bne:{loops[2 * pair].start:x}:{OUTER_TRIPS}")
    edges.append(f"{wrap_pc:x}:jal:{BASE:x}")
    body = [insn for loop in loops for insn in loop.body]
    branches = [insn for insn in body if insn.role == "cond"]
    compressed = sum(1 for insn in body if insn.size == 2) + sum(1 for loop in loops if loop.edge == "c.bnez")
    count = len(body) + len(loops) + PAIRS + 1

    options = f"--seed {seed}" + (f" --conds {conds}" if conds else "")
    lines = [
        f"// Written by dv/scripts/gen_counted_loops.py {options}, kernel {index}; not to be edited",
        f"// loop_check edges {' '.join(edges)}",
    ]
    if branches:
        lines.append("// loop_check not_taken "
                     + " ".join(f"{insn.pc:x}:{insn.mnemonic}:{insn.target:x}" for insn in branches))
    summary = f"// {count} instructions, {compressed} compressed, {length} instructions a pass"
    if branches:
        summary += f", {len(branches)} of them never-taken branches"
    lines += [
        f"// loop_check passes {passes}",
        f"// loop_check warm_passes {warm_passes}",
        summary,
        "",
        "  .option norelax",
        "  .option rvc",
        "",
        "  .macro wide insn:vararg",
        "  .option push",
        "  .option norvc",
        "  \\insn",
        "  .option pop",
        "  .endm",
        "",
        "  .text",
        "  .balign 0x10000",
        f"  .globl {name}_top",
        f"{name}_top:",
    ]
    for index_loop, loop in enumerate(loops):
        pair = index_loop // 2
        lines.append("")
        lines.append(f"  // {loop.name.upper()}, {loop.trips} trips, {len(loop.body) + 1} instructions")
        lines.append(f"{name}_{loop.name}:")
        for insn in loop.body:
            if insn.role == "load":
                lines.append(f"  .globl {name}_fault")
                lines.append(f"{name}_fault:")
            lines.append(f"  {insn.text()}")
        if loop.edge == "c.bnez":
            lines.append(f"  c.bnez {loop.counter}, {name}_{loop.name}")
        else:
            lines.append(f"  wide bne {loop.counter}, zero, {name}_{loop.name}")
        if index_loop % 2:
            lines.append(f"  wide bne {OUTER[pair]}, zero, {name}_{loops[index_loop - 1].name}")
    lines.append(f"  wide jal zero, {name}_top")

    saved = ["ra", "s0", "s1", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11"]
    lines += ["", "  .balign 4", "  .globl main", "main:", f"  addi sp, sp, -{8 * (len(saved) + 1)}"]
    lines += [f"  sd {register}, {8 * (len(saved) - at)}(sp)" for at, register in enumerate(saved)]
    lines += [
        "",
        f"  la t0, {name}_end",
        "  csrw mtvec, t0",
        f"  li {PASS_COUNTER}, {passes * OUTER_TRIPS * trips[0][0]}",
    ]
    for pair in range(PAIRS):
        lines.append(f"  li {INNER[2 * pair]}, {trips[pair][0]}")
        lines.append(f"  li {OUTER[pair]}, {OUTER_TRIPS * trips[pair][0]}")
    lines += [
        f"  j {name}_top",
        "",
        "  // The fault with the pass counter at -1 ends the run after exactly the passes above",
        "  .balign 4",
        f"{name}_end:",
        "  csrr t1, mcause",
        f"  addi a0, t1, -{LOAD_FAULT}",
        "  csrr t1, mepc",
        f"  la t2, {name}_fault",
        "  sub t1, t1, t2",
        "  or a0, a0, t1",
        f"  addi t1, {PASS_COUNTER}, 1",
        "  or a0, a0, t1",
        "  la t1, lk_trap_entry",
        "  csrw mtvec, t1",
        "",
    ]
    lines += [f"  ld {register}, {8 * (len(saved) - at)}(sp)" for at, register in reversed(list(enumerate(saved)))]
    lines += [f"  addi sp, sp, {8 * (len(saved) + 1)}", "  ret", ""]

    text = "\n".join(lines)
    # Unchanged kernels keep their date, so that make keeps their images and traces
    try:
        with open(path) as f:
            if f.read() == text:
                return
    except OSError:
        pass
    with open(path, "w") as f:
        f.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--conds", type=int, default=0, help="never-taken branches in each inner loop")
    parser.add_argument("--out", required=True, help="folder of the generated programs")
    args = parser.parse_args()
    if not 0 <= args.conds <= MAX_CONDS:
        parser.error(f"--conds must be 0 to {MAX_CONDS}")
    os.makedirs(args.out, exist_ok=True)
    prefix = f"loopset_c{args.conds}_{args.seed}" if args.conds else f"loopset_{args.seed}"
    for index in range(args.count):
        name = f"{prefix}_{index:02d}"
        rng = random.Random(f"{args.seed}:{index}")
        write_kernel(os.path.join(args.out, f"{name}.S"), name, args.seed, args.conds, index, rng)
        print(name)


if __name__ == "__main__":
    main()
