#!/usr/bin/env python3
"""Golden path from the QEMU execution log, trace checks and $readmemh images."""

import argparse
import re
import struct
import subprocess
import sys
import threading

RAM_BASE = 0x80000000
QEMU = "qemu-system-riscv64"
QEMU_VERSION = "10.0"
QEMU_TIMEOUT = 900
MAX_INSTRUCTIONS = 2_000_000
CSR_SATP = 0x180
CSR_PMPCFG0 = 0x3A0
CSR_PMPADDR0 = 0x3B0
PRIV_NAMES = {0: "U", 1: "S", 3: "M"}

# riscv TB flags of QEMU 10.0, bits 23:22 hold the privilege of the fetch
TB_FLAGS_PRIV_SHIFT = 22

RE_SEPARATOR = re.compile(r"^(-{16})?$")
RE_IN = re.compile(r"^IN: ")
RE_INSN = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{4}|[0-9a-f]{8})\s")
RE_TRACE = re.compile(r"^Trace \d+: (0x[0-9a-f]+) \[[0-9a-f]{8}/([0-9a-f]{16})/([0-9a-f]{8})/[0-9a-f]{8}\] ")
RE_STOP = re.compile(r"^Stopped execution of TB chain before (0x[0-9a-f]+) \[([0-9a-f]{16})\]")
RE_PMP = re.compile(r"^pmp(cfg|addr)_csr_write hart 0: write (?:reg|addr)(\d+), val: 0x([0-9a-f]+)$")
RE_DUMP = re.compile(r"^ ([a-z][a-z0-9]*) +([0-9a-f]{16})$")
RE_VIRT = re.compile(r"^ V += +([01])$")
RE_GPRS = re.compile(r"^( x\d+/[a-z0-9]+ +[0-9a-f]{16}){4} *$")

RE_I = re.compile(r"^I ([0-9a-f]{16}) ([0-9a-f]{4}|[0-9a-f]{8}) ([MSU])$")
RE_C = re.compile(r"^C ([0-9a-f]{3}) ([0-9a-f]{16})$")
RE_P = re.compile(r"^P ([0-9a-f]{16}) ((?:[0-9a-f]{2})+)$")


class TraceError(Exception):
    pass


class Elf:
    """Loadable segments at their physical addresses, and the symbol table."""

    def __init__(self, path):
        with open(path, "rb") as f:
            data = f.read()
        if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
            raise TraceError(f"{path}: not a little-endian ELF64 file")
        self.entry, phoff, shoff = struct.unpack_from("<QQQ", data, 0x18)
        phentsize, phnum, shentsize, shnum = struct.unpack_from("<HHHH", data, 0x36)
        self.segments = []
        for i in range(phnum):
            ptype, _, offset, _, paddr, filesz, memsz = struct.unpack_from("<IIQQQQQ", data, phoff + i * phentsize)
            if ptype == 1 and memsz:
                body = data[offset:offset + filesz] + bytes(memsz - filesz)
                self.segments.append((paddr, body))
        self.symbols = {}
        sections = [struct.unpack_from("<IIQQQQII", data, shoff + i * shentsize) for i in range(shnum)]
        for _, stype, _, _, offset, size, link, _ in sections:
            if stype != 2:
                continue
            strtab = sections[link]
            for at in range(offset, offset + size, 24):
                name, _, _, _, value, _ = struct.unpack_from("<IBBHQQ", data, at)
                start = strtab[4] + name
                label = data[start:data.index(b"\0", start)].decode()
                if label:
                    self.symbols[label] = value

    def read(self, address, count):
        out = bytearray(count)
        for base, body in self.segments:
            low = max(address, base)
            high = min(address + count, base + len(body))
            if low < high:
                out[low - address:high - address] = body[low - base:high - base]
        return bytes(out)


class Converter:
    """Turns QEMU's in_asm, exec and cpu log into golden trace records.

    A record is [P lines, I line, C lines]. Nothing is written out until the log ends,
    because a patch is only known when the changed code first runs, after its fence.i."""

    def __init__(self, elf):
        self.elf = elf
        self.halt = elf.symbols.get("lk_halt")
        if self.halt is None:
            raise TraceError("ELF has no lk_halt symbol")
        self.by_pointer = {}
        self.translated = None
        self.current = None
        self.records = []
        self.started = False
        self.halted = False
        self.satp = None
        self.patched = {}
        self.last_run = {}
        self.last_fence = None
        self.line_number = 0

    def fail(self, message):
        raise TraceError(f"log line {self.line_number}: {message}")

    def feed(self, line):
        self.line_number += 1
        line = line.rstrip("\n")
        if RE_SEPARATOR.match(line) or RE_IN.match(line):
            return
        match = RE_INSN.match(line)
        if match:
            if self.translated is not None:
                self.fail("translation block holds more than one instruction")
            self.translated = (int(match.group(1), 16), match.group(2))
            return
        match = RE_TRACE.match(line)
        if match:
            self.on_trace(match.group(1), int(match.group(2), 16), int(match.group(3), 16))
            return
        match = RE_DUMP.match(line)
        if match:
            self.on_state(match.group(1), int(match.group(2), 16))
            return
        match = RE_VIRT.match(line)
        if match:
            if match.group(1) != "0":
                self.fail("virtualization mode is not supported")
            return
        if RE_GPRS.match(line):
            return
        match = RE_PMP.match(line)
        if match:
            base = CSR_PMPCFG0 if match.group(1) == "cfg" else CSR_PMPADDR0
            self.add_csr(base + int(match.group(2)), int(match.group(3), 16))
            return
        match = RE_STOP.match(line)
        if match:
            self.on_stop(int(match.group(2), 16))
            return
        self.fail(f"unexpected line: {line!r}")

    def on_trace(self, pointer, pc, flags):
        if self.current is not None:
            self.fail("previous instruction has no CPU state")
        if self.translated is not None:
            if self.translated[0] != pc:
                self.fail(f"translation of {self.translated[0]:#x} executed as {pc:#x}")
            self.by_pointer[pointer] = self.translated
            self.translated = None
        known = self.by_pointer.get(pointer)
        if known is None or known[0] != pc:
            self.fail(f"no translation for block {pointer} at {pc:#x}")
        if not self.started:
            if pc != self.elf.entry:
                self.current = "skip"
                return
            self.started = True
        if self.halted or pc == self.halt:
            self.halted = True
            self.current = "skip"
            return
        priv = PRIV_NAMES.get((flags >> TB_FLAGS_PRIV_SHIFT) & 3)
        if priv is None:
            self.fail(f"reserved privilege in TB flags {flags:#x}")
        self.current = {"pc": pc, "encoding": known[1], "priv": priv}

    def on_state(self, name, value):
        if self.current is None:
            self.fail(f"CPU state {name} outside an executed block")
        if name == "pc" and self.current != "skip" and value != self.current["pc"]:
            self.fail(f"CPU state pc {value:#x} differs from the block pc")
        if name != "satp":
            return
        previous = self.records[-1] if self.records else None
        if previous is not None and value != self.satp and not previous["writes_satp"]:
            self.fail(f"satp changed to {value:#x} by an instruction that does not write it")
        if previous is not None and previous["writes_satp"] and self.current != "skip":
            if self.current["pc"] == previous["next_pc"]:
                # a block stopped after the write gives a second CPU state for the same write
                if not previous["satp_logged"]:
                    previous["c"].append(f"C {CSR_SATP:03x} {value:016x}")
                previous["satp_logged"] = True
            elif value != self.satp:
                self.fail("satp changed by an instruction that trapped")
        self.satp = value
        if self.current != "skip":
            self.commit(self.current)
        self.current = None

    def commit(self, insn):
        pc = insn["pc"]
        encoding = insn["encoding"]
        word = int(encoding, 16)
        size = len(encoding) // 2
        executed = word.to_bytes(size, "little")
        translated = insn["priv"] != "M" and (self.satp >> 60) != 0
        halves = []
        for offset in range(0, size, 2):
            address = self.physical(pc + offset) if translated else pc + offset
            halves.append((address, executed[offset:offset + 2]))

        index = len(self.records)
        record = {"p": [], "line": f"I {pc:016x} {encoding} {insn['priv']}", "c": [], "pc": pc}
        for address, value in halves:
            if self.patched.get(address, self.elf.read(address, 2)) == value:
                continue
            fence = self.last_fence
            if fence is None or fence < self.last_run.get(address, -1):
                self.fail(f"code at {address:#x} changed with no fence.i since it last ran")
            self.records[fence]["p"].append(f"P {address:016x} {value.hex()}")
            self.patched[address] = value

        for address, _ in halves:
            self.last_run[address] = index
        if size == 4 and (word & 0x707F) == 0x100F:
            self.last_fence = index
        record["writes_satp"] = writes_csr(word, size, CSR_SATP)
        record["satp_logged"] = False
        record["next_pc"] = pc + size
        self.records.append(record)
        if len(self.records) > MAX_INSTRUCTIONS:
            self.fail(f"more than {MAX_INSTRUCTIONS} instructions")

    def physical(self, va):
        root = (self.satp & ((1 << 44) - 1)) << 12
        if (self.satp >> 60) != 8:
            self.fail(f"unsupported satp mode in {self.satp:#x}")
        table = root
        for level in (2, 1, 0):
            vpn = (va >> (12 + 9 * level)) & 0x1FF
            pte = int.from_bytes(self.elf.read(table + 8 * vpn, 8), "little")
            if not pte & 1:
                self.fail(f"no valid PTE for fetch at {va:#x} in the image tables")
            if pte & 0xA:
                if not pte & 0x8:
                    self.fail(f"fetch at {va:#x} through a page without X")
                span = (1 << (12 + 9 * level)) - 1
                return (((pte >> 10) << 12) & ~span) | (va & span)
            table = (pte >> 10) << 12
        self.fail(f"no leaf PTE for fetch at {va:#x}")

    def add_csr(self, csr, value):
        if self.current is not None:
            self.fail("CSR write before the CPU state of its instruction")
        if self.started and not self.halted:
            if not self.records:
                self.fail("CSR write with no instruction before it")
            self.records[-1]["c"].append(f"C {csr:03x} {value:016x}")

    def on_stop(self, pc):
        if self.current is not None:
            self.fail("block stopped before its CPU state")
        if self.halted:
            return
        if not self.records or self.records[-1]["pc"] != pc or self.records[-1]["c"]:
            self.fail(f"stopped block at {pc:#x} is not the last instruction")
        self.records.pop()

    def lines(self, ended):
        if self.current is not None or self.translated is not None:
            self.fail("log ends inside a block")
        if not self.started:
            self.fail("program never reached its entry point")
        if not (self.halted or ended):
            self.fail("program did not reach lk_halt")
        for record in self.records:
            yield from record["p"]
            yield record["line"]
            yield from record["c"]
        yield "E"


def writes_csr(word, size, csr):
    if size != 4 or (word & 0x7F) != 0x73 or (word >> 20) != csr:
        return False
    funct3 = (word >> 12) & 7
    source = (word >> 15) & 0x1F
    return funct3 in (1, 5) or (funct3 in (2, 3, 6, 7) and source != 0)


def qemu_command(elf_path):
    return [
        QEMU, "-M", "virt", "-m", "128M", "-smp", "1", "-bios", "none", "-kernel", elf_path,
        "-nodefaults", "-display", "none", "-serial", "none", "-monitor", "none",
        "-accel", "tcg,one-insn-per-tb=on",
        "-d", "in_asm,exec,nochain,cpu,trace:pmpcfg_csr_write,trace:pmpaddr_csr_write",
    ]


def check_qemu():
    try:
        banner = subprocess.run([QEMU, "--version"], capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError) as error:
        raise TraceError(f"cannot run {QEMU}: {error}")
    match = re.search(r"version (\d+\.\d+)", banner)
    if not match or match.group(1) != QEMU_VERSION:
        raise TraceError(f"{QEMU} {QEMU_VERSION} is required (its TB flag layout is assumed), found: {banner.strip()}")


def make_trace(args):
    elf = Elf(args.elf)
    converter = Converter(elf)
    header = [f"# golden trace of {args.elf}"]
    if args.from_log:
        with open(args.from_log) as log:
            for line in log:
                converter.feed(line)
        lines = list(converter.lines(ended=False))
        header.append(f"# converted from {args.from_log}")
    else:
        check_qemu()
        process = subprocess.Popen(qemu_command(args.elf), stdin=subprocess.DEVNULL,
                                   stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
        timer = threading.Timer(QEMU_TIMEOUT, process.kill)
        timer.start()
        try:
            for line in process.stderr:
                converter.feed(line)
            code = process.wait()
        finally:
            timer.cancel()
            if process.poll() is None:
                process.kill()
                process.wait()
        if code != 0:
            raise TraceError(f"program failed under {QEMU} with exit status {code}")
        lines = list(converter.lines(ended=True))
        header.append(f"# {QEMU} {QEMU_VERSION} execution log, exit status 0")
    check_lines(lines, args.out)
    with open(args.out, "w") as out:
        out.write("\n".join(header + lines) + "\n")
    print(f"{args.out}: {sum(1 for x in lines if x[0] == 'I')} instructions")


def check_lines(lines, name, minimum=None, maximum=None, csrs=(), privs=(), patches=False):
    counts = {"I": 0, "C": 0, "P": 0}
    seen_csrs = set()
    seen_privs = set()
    previous = None
    pending_patch = False
    for number, line in enumerate(lines, 1):
        where = f"{name}:{number}"
        if line.startswith("#"):
            continue
        if previous == "E":
            raise TraceError(f"{where}: line after E")
        match_i = RE_I.match(line)
        if match_i:
            encoding = int(match_i.group(2), 16)
            if (len(match_i.group(2)) == 4) != ((encoding & 3) != 3):
                raise TraceError(f"{where}: encoding width does not match its low bits")
            if pending_patch and (len(match_i.group(2)) != 8 or (encoding & 0x707F) != 0x100F):
                raise TraceError(f"{where}: P lines not followed by fence.i")
            pending_patch = False
            seen_privs.add(match_i.group(3))
            counts["I"] += 1
            previous = "I"
        elif RE_C.match(line):
            if previous not in ("I", "C"):
                raise TraceError(f"{where}: C line not after an instruction")
            seen_csrs.add(int(line[2:5], 16))
            counts["C"] += 1
            previous = "C"
        elif RE_P.match(line):
            pending_patch = True
            counts["P"] += 1
            previous = "P"
        elif line == "E":
            if pending_patch:
                raise TraceError(f"{where}: P lines at the end")
            previous = "E"
        else:
            raise TraceError(f"{where}: malformed line {line!r}")
    if previous != "E":
        raise TraceError(f"{name}: does not end in E")
    if minimum is not None and counts["I"] < minimum:
        raise TraceError(f"{name}: {counts['I']} instructions, fewer than {minimum}")
    if maximum is not None and counts["I"] > maximum:
        raise TraceError(f"{name}: {counts['I']} instructions, more than {maximum}")
    for csr in csrs:
        if csr not in seen_csrs:
            raise TraceError(f"{name}: no write of CSR {csr:03x}")
    for priv in privs:
        if priv not in seen_privs:
            raise TraceError(f"{name}: no instruction in {priv}-mode")
    if patches and not counts["P"]:
        raise TraceError(f"{name}: no P lines")
    return counts


def count_after_marker(lines, name, elf_path, symbol):
    """I lines after the first instruction of the marker function."""
    symbols = Elf(elf_path).symbols
    if symbol not in symbols:
        raise TraceError(f"{elf_path}: no symbol {symbol}")
    marker = f"I {symbols[symbol]:016x} "
    count = None
    for line in lines:
        if not line.startswith("I "):
            continue
        if count is not None:
            count += 1
        elif line.startswith(marker):
            count = 0
    if count is None:
        raise TraceError(f"{name}: the marker {symbol} at {symbols[symbol]:#x} is never reached")
    return count


def check_trace(args):
    with open(args.trace) as f:
        lines = f.read().splitlines()
    counts = check_lines(lines, args.trace, args.min, args.max, [int(x, 16) for x in args.csr], args.priv, args.patch)
    marker = ""
    if args.marker:
        if not args.elf:
            raise TraceError("--marker needs --elf")
        after = count_after_marker(lines, args.trace, args.elf, args.marker)
        if args.after is not None and after < args.after:
            raise TraceError(f"{args.trace}: {after} instructions after {args.marker}, fewer than {args.after}")
        marker = f", {after} I after {args.marker}"
    elif args.after is not None:
        raise TraceError("--after needs --marker")
    print(f"{args.trace}: ok, {counts['I']} I, {counts['C']} C, {counts['P']} P{marker}")


def make_hex(args):
    elf = Elf(args.elf)
    words = {}
    for base, body in elf.segments:
        if base < RAM_BASE:
            raise TraceError(f"segment at {base:#x} lies below RAM")
        for address in range(base & ~3, base + len(body), 4):
            words[(address - RAM_BASE) >> 2] = elf.read(address, 4)
    lines = []
    expected = None
    for index in sorted(words):
        if index != expected:
            lines.append(f"@{index:08x}")
        lines.append(f"{int.from_bytes(words[index], 'little'):08x}")
        expected = index + 1
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    trace = commands.add_parser("trace", help="run the ELF under QEMU and write its golden trace")
    trace.add_argument("elf")
    trace.add_argument("out")
    trace.add_argument("--from-log", help="convert a saved QEMU log instead of running QEMU")
    check = commands.add_parser("check", help="check a golden trace")
    check.add_argument("trace")
    check.add_argument("--min", type=int)
    check.add_argument("--max", type=int)
    check.add_argument("--csr", action="append", default=[], help="CSR number in hex that must be written")
    check.add_argument("--priv", action="append", default=[], choices="MSU", help="mode that must appear")
    check.add_argument("--patch", action="store_true", help="require P lines")
    check.add_argument("--elf", help="ELF of the trace, for --marker")
    check.add_argument("--marker", help="symbol whose first instruction the trace must reach")
    check.add_argument("--after", type=int, help="least number of I lines after the marker")
    image = commands.add_parser("hex", help="write the $readmemh image of an ELF")
    image.add_argument("elf")
    image.add_argument("out")
    args = parser.parse_args()
    try:
        {"trace": make_trace, "check": check_trace, "hex": make_hex}[args.command](args)
    except TraceError as error:
        sys.exit(f"golden.py: {error}")


if __name__ == "__main__":
    main()
