#!/usr/bin/env python3
"""Port budgets of each unit from the arrival and slack at every unit port bit of the whole IFU.

Usage: budgets.py PORTS_REPORT PERIOD MARGIN IFU_INPUT OUT_TCL OUT_TABLE OUT_CROSSINGS INSTANCE=MODULE...
"""

import math
import re
import sys
from collections import defaultdict

# Budgets are written in steps of this many ps, inputs rounded up and outputs down
STEP = 10
RESET = "i_rst_n"

# Each side of a border counts this many ps beyond its logic in the stretch, for the port buffer
# and the wire to the die edge that the unit layout adds, so that a short side still gets a part
# of the slack
ALLOWANCE = 100.0

BIT = re.compile(r"^BIT (\S+) (\S+?)(?:\[(\d+)\])? (input|output) (\S+) (\S+) (\S+) (\S+) (.*)$")
THROUGH = re.compile(r"^THROUGH (\S+) (\S+) (\S+) (\S+)$")
THROUGH_COUNT = re.compile(r"^THROUGH_COUNT (\S+) (\d+)$")


def fail(message):
    print(f"budgets.py: {message}", file=sys.stderr)
    sys.exit(1)


def number(text):
    try:
        return float(text)
    except ValueError:
        return None


def border_time(arrival, slack, period, margin, span):
    """Time at a border on the delay-proportional stretch of the paths through it.

    The netlist is timed with the margin as setup uncertainty, so a path through the border
    takes arrival ps before it and period - margin - arrival - slack after it. Each part counts
    ALLOWANCE ps more than its logic, and both are scaled by the same factor so that the whole
    path just fills span plus the two allowances. The time grows along any path, so where the
    netlist meets the clock a path from one port of a unit to another keeps at least its own
    delay between the two border times, and the driver's share never ends before its arrival
    nor after the receiver's required time.
    """
    before = arrival + ALLOWANCE
    after = period - margin - arrival - slack + ALLOWANCE
    return (span + 2 * ALLOWANCE) * before / (before + after) - ALLOWANCE


def parse(path):
    bits = []
    through = []
    counts = {}
    summary = {}
    with open(path) as report:
        for line in report:
            line = line.rstrip("\n")
            match = BIT.match(line)
            if match:
                instance, port, index, direction, driver, arrival, slack, readers, net = \
                    match.groups()
                bits.append({"instance": instance, "port": port,
                             "bit": None if index is None else int(index),
                             "direction": direction, "driver": driver,
                             "arrival": number(arrival), "slack": number(slack),
                             "readers": [] if readers == "-" else readers.split(","),
                             "net": net})
                continue
            match = THROUGH.match(line)
            if match:
                instance, source, sink, slack = match.groups()
                through.append((instance, source, sink, number(slack)))
                continue
            match = THROUGH_COUNT.match(line)
            if match:
                counts[match.group(1)] = int(match.group(2))
                continue
            if line.startswith("WNS ") or line.startswith("TNS "):
                summary[line[:3]] = number(line[4:])
    return bits, through, counts, summary


def budget(entry, period, margin, ifu_input):
    """Border times of one port bit for layout and for synthesis, and how they were found.

    The layout time lies on the stretch over the whole period, the synthesis time on the
    stretch over the period less the margin. No time means the fixed share.
    """
    if entry["port"] == "i_clk":
        return None, None, "clock"
    arrival, slack = entry["arrival"], entry["slack"]
    if entry["port"] == RESET and arrival is None:
        # Synthesis leaves the reset input untimed, so it takes the IFU's input delay
        return ifu_input, ifu_input, "reset"
    if entry["direction"] == "input" and entry["driver"] == "port":
        # The IFU's own input time, which no stretch can move
        return arrival, arrival, "ifu_input"
    if entry["driver"] == "none" or arrival is None:
        return None, None, "no arrival"
    if entry["direction"] == "output" and entry["readers"] == ["port"] and slack is not None:
        # The IFU's own output deadline, which the slack gives less the margin
        return arrival + slack + margin, arrival + slack, "ifu_output"
    if slack is None:
        # Nothing timed reads the net beyond its driver's unit, so no path crosses here. The
        # output keeps the whole period and the input takes the driver's own arrival.
        if entry["direction"] == "output":
            return period, period - margin, "unread"
        return arrival, arrival, "unread"
    return (border_time(arrival, slack, period, margin, period),
            border_time(arrival, slack, period, margin, period - margin), "path")


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for value in numbers:
        if spans and value == spans[-1][1] + 1:
            spans[-1][1] = value
        else:
            spans.append([value, value])
    return " ".join(str(low) if low == high else f"{low}-{high}" for low, high in spans)


def main():
    if len(sys.argv) < 9:
        fail("usage: budgets.py PORTS_REPORT PERIOD MARGIN IFU_INPUT OUT_TCL OUT_TABLE "
             "OUT_CROSSINGS INSTANCE=MODULE...")
    report, period, margin, ifu_input, out_tcl, out_table, out_crossings = sys.argv[1:8]
    period, margin, ifu_input = float(period), float(margin), float(ifu_input)
    if not 0 <= margin < period:
        fail(f"margin {margin} outside the period")
    modules = dict(word.split("=", 1) for word in sys.argv[8:])
    bits, through, counts, summary = parse(report)
    if not bits:
        fail("no port bit in the report")
    if "WNS" not in summary:
        fail("no worst slack of the whole netlist in the report")
    for instance in modules:
        if not any(entry["instance"] == instance for entry in bits):
            fail(f"no port bit of {instance} in the report")
    unknown = {entry["instance"] for entry in bits} - set(modules)
    if unknown:
        fail(f"unknown instances {sorted(unknown)}")

    for entry in bits:
        entry["time"], entry["synthesis_time"], entry["note"] = budget(entry, period, margin,
                                                                       ifu_input)

    # Driver and receiver of one net share the time, so the rule holds by construction. Check it
    # on the rounded figures of both stretches anyway, on every net that a unit output drives
    # into another unit and that a timed path crosses.
    by_net = defaultdict(list)
    for entry in bits:
        by_net[entry["net"]].append(entry)
    for entry in bits:
        rounding = math.ceil if entry["direction"] == "input" else math.floor
        if entry["time"] is not None:
            entry["rounded"] = int(rounding(entry["time"] / STEP) * STEP)
            entry["rounded_synthesis"] = int(rounding(entry["synthesis_time"] / STEP) * STEP)
    for net, entries in by_net.items():
        timed = [e for e in entries if e.get("rounded") is not None and e["note"] != "unread"]
        drivers = [e for e in timed if e["direction"] == "output"]
        receivers = [e for e in timed if e["direction"] == "input"]
        for driver in drivers:
            for receiver in receivers:
                for key in ("rounded", "rounded_synthesis"):
                    if receiver[key] < driver[key]:
                        fail(f"{net}: {receiver['instance']}/{receiver['port']} assumed at "
                             f"{receiver[key]} before {driver['instance']}/{driver['port']} "
                             f"is due at {driver[key]} ({key})")

    # Budget table, bits of one port grouped by time
    groups = defaultdict(lambda: defaultdict(list))
    directions = {}
    for entry in bits:
        if entry.get("rounded") is None:
            continue
        key = (entry["instance"], entry["port"])
        directions[key] = entry["direction"]
        times = (entry["rounded"], entry["rounded_synthesis"])
        groups[key][times].append(-1 if entry["bit"] is None else entry["bit"])
    with open(out_tcl, "w") as tcl:
        tcl.write("# Generated by syn/budget/budgets.py (make budgets) from the arrival and slack at "
                  "every unit port bit\n# of the whole IFU. Per unit and port: direction, then "
                  "each pair of times in ps after the clock\n# edge (an input's arrival, an "
                  "output's deadline), for layout and for synthesis, with the bits it\n# holds "
                  "for, - for a one-bit port. Synthesis keeps the margin below for layout.\n")
        tcl.write(f"set budget_margin {margin:g}\n")
        tcl.write("set port_times {\n")
        for instance, module in sorted(modules.items(), key=lambda item: item[1]):
            tcl.write(f"  {module} {{\n")
            for key in sorted(k for k in groups if k[0] == instance):
                parts = []
                for (time, synthesis_time), indices in sorted(groups[key].items()):
                    spec = "-" if indices == [-1] else ranges(indices)
                    parts.append(f"{{{time} {synthesis_time} {{{spec}}}}}")
                tcl.write(f"    {key[1]} {{{directions[key]} {' '.join(parts)}}}\n")
            tcl.write("  }\n")
        tcl.write("}\n")

    # One line a port: time range over its bits, and the bits that keep the fixed share
    ports = defaultdict(list)
    for entry in bits:
        ports[(entry["instance"], entry["port"], entry["direction"])].append(entry)
    with open(out_table, "w") as table:
        table.write(f"whole netlist: worst setup slack {summary['WNS']:.1f} ps, total "
                    f"{summary.get('TNS', float('nan')):.1f} ps, with the {margin:g} ps margin\n")
        table.write("unit port direction bits budgeted time_ps synthesis_time_ps "
                    "fixed_share_or_unread\n")
        for (instance, port, direction), entries in ports.items():
            times = [e["rounded"] for e in entries if e.get("rounded") is not None]
            synthesis_times = [e["rounded_synthesis"] for e in entries
                               if e.get("rounded") is not None]
            reasons = sorted({e["note"] for e in entries if e["time"] is None or e["note"] == "unread"})
            span = f"{min(times)}-{max(times)}" if times else "-"
            synthesis_span = f"{min(synthesis_times)}-{max(synthesis_times)}" if times else "-"
            table.write(f"{modules[instance]} {port} {direction} {len(entries)} {len(times)} {span} "
                        f"{synthesis_span} "
                        f"{','.join(r.replace(' ', '_') for r in reasons) or '-'}\n")

    # Crossings: each unit output into another unit, with the driver's and receiver's share
    with open(out_crossings, "w") as crossings:
        crossings.write("driver port -> receivers: driver deadline (ps after the edge, over the "
                        "bits), receiver time to the period end\n")
        for (instance, port, direction), entries in ports.items():
            if direction != "output":
                continue
            receivers = set()
            for entry in entries:
                for other in by_net[entry["net"]]:
                    if other["direction"] == "input" and other["instance"] != instance:
                        receivers.add(f"{modules[other['instance']]}.{other['port']}")
                if "port" in entry["readers"]:
                    receivers.add("ifu output")
            if not receivers:
                continue
            times = [e["rounded"] for e in entries
                     if e.get("rounded") is not None and e["note"] != "unread"]
            others = len(entries) - len(times)
            extra = f" ({others} of {len(entries)} bits untimed or unread)" if others else ""
            if not times:
                crossings.write(f"{modules[instance]}.{port} -> {' '.join(sorted(receivers))}: "
                                f"no timed bit{extra}\n")
                continue
            low, high = min(times), max(times)
            driver = f"{low}" if low == high else f"{low}-{high}"
            receiver = f"{period - high:.0f}" if low == high else f"{period - high:.0f}-{period - low:.0f}"
            crossings.write(f"{modules[instance]}.{port} -> {' '.join(sorted(receivers))}: "
                            f"{driver} / {receiver}{extra}\n")
        crossings.write("\nthrough paths of the worst endpoints: unit input -> output, worst slack "
                        "in the netlist, input times and output deadlines over the port bits\n")
        for instance, count in sorted(counts.items()):
            crossings.write(f"{modules[instance]}: {count} paths enumerated\n")
        for instance, source, sink, slack in through:
            spans = []
            for port, direction in ((source, "input"), (sink, "output")):
                times = [e["rounded"] for e in ports.get((instance, port, direction), [])
                         if e.get("rounded") is not None and e["note"] != "unread"]
                spans.append(f"{min(times)}-{max(times)}" if times else "none")
            crossings.write(f"{modules[instance]}.{source} -> {modules[instance]}.{sink}: slack "
                            f"{slack}, in {spans[0]}, out {spans[1]}\n")


if __name__ == "__main__":
    main()
