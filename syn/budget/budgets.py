#!/usr/bin/env python3
"""Port budgets of each unit from the worst paths of the whole IFU.

Usage: budgets.py PORTS_REPORT PERIOD IFU_INPUT IFU_OUTPUT OUT_TCL OUT_TABLE INSTANCE=MODULE...

PORTS_REPORT is what ports.tcl prints. Along the worst path through a unit port, a positive
slack is shared equally among the unit segments the path crosses, and a negative one in
proportion to their delay. The time at each border is the arrival there plus the shares before
it. An output port gets the earliest such time of its paths, and an input port the latest, and
an input port is never given a time earlier than any port that drives it. So for every path
between two units the driver meets its time, the receiver assumes it, and the two budgets add up
to the period.
"""

import re
import sys

# The netlist leaves the buffering of large fan-outs to the layout, so a net with thousands of
# loads shows up as one stage of several ns. A worst path with a stage slower than this is not
# taken for a budget, and its port keeps the fallback share of unit.sdc.
STAGE_LIMIT = 250.0

LINE = re.compile(r"^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)\s+\((.*)\)\s*$")
SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")


def fail(message):
    print(f"budgets.py: {message}", file=sys.stderr)
    sys.exit(1)


def label(pin, instances):
    head = pin.split("/", 1)[0]
    return head if "/" in pin and head in instances else None


def border_times(lines, slack, instances):
    """Entry and exit time of each unit segment of one path, with the slack shared out."""
    points = [(label(pin, instances), time) for _, time, pin in lines]
    last = len(points) - 1

    # A deficit is shared in proportion to delay, so that where the kept-module netlist misses
    # the clock, a short segment is not left a deficit larger than itself. Spare time is shared
    # equally, so that a segment that only leaves a register still gets its part for wires.
    start, end = points[0][1], points[last][1]
    length = end - start

    # Unit segments in path order, each with the time at which the path enters it (None when
    # it starts at a register inside) and leaves it (None when it ends at a register inside)
    segments = []
    for index, (unit, time) in enumerate(points):
        if unit is None:
            continue
        if index == 0 or points[index - 1][0] != unit:
            segments.append([unit, points[index - 1][1] if index > 0 else None, None])
        if index < last and points[index + 1][0] != unit:
            segments[-1][2] = time

    count = len(segments)
    times = []
    for number, (unit, entry, exit_time) in enumerate(segments, start=1):
        if slack < 0 and length > 0:
            entry_time = None if entry is None else entry + slack * (entry - start) / length
            leave_time = (None if exit_time is None
                          else exit_time + slack * (exit_time - start) / length)
        else:
            entry_time = None if entry is None else entry + slack * (number - 1) / count
            leave_time = None if exit_time is None else exit_time + slack * number / count
        times.append((unit, entry_time, leave_time))
    return times


def parse(path):
    ports = []
    current = None
    with open(path) as report:
        for raw in report:
            text = raw.rstrip("\n")
            if text.startswith("PORT "):
                _, instance, port, direction, width = text.split()
                current = {"instance": instance, "port": port, "direction": direction,
                           "width": int(width), "conn": [], "lines": [], "slack": None,
                           "in_path": False}
            elif text.startswith("CONN"):
                names = re.findall(r"\{([^}]*)\}|(\S+)", text[4:])
                current["conn"] = [re.sub(r"\[\d+\]$", "", a or b) for a, b in names]
            elif text == "END":
                ports.append(current)
                current = None
            elif current is not None:
                if "Delay" in text and "Time" in text:
                    current["in_path"] = True
                match = LINE.match(text)
                if match and current["in_path"] and current["slack"] is None:
                    pin = match.group(3)
                    if "data arrival time" not in text:
                        current["lines"].append((float(match.group(1)), float(match.group(2)),
                                                 pin))
                if "data arrival time" in text:
                    current["in_path"] = False
                slack = SLACK.match(text)
                if slack:
                    current["slack"] = float(slack.group(1))
    if current is not None:
        fail("report ends inside a port")
    return ports


def main():
    if len(sys.argv) < 8:
        fail("usage: budgets.py PORTS_REPORT PERIOD IFU_INPUT IFU_OUTPUT OUT_TCL OUT_TABLE "
             "INSTANCE=MODULE...")
    report, period, ifu_input, ifu_output, out_tcl, out_table = sys.argv[1:7]
    period, ifu_input, ifu_output = float(period), float(ifu_input), float(ifu_output)
    modules = dict(word.split("=", 1) for word in sys.argv[7:])
    ports = parse(report)
    if not ports:
        fail("no port in the report")

    # Time at each port from its own worst path
    times = {}
    notes = {}
    for entry in ports:
        key = (entry["instance"], entry["port"])
        if entry["instance"] not in modules:
            fail(f"unknown instance {entry['instance']}")
        if entry["slack"] is None:
            # No timed path: the clock, and reset, which synthesis leaves untimed
            if entry["direction"] == "input":
                times[key] = None if entry["port"] == "i_clk" else ifu_input
            else:
                # An output with no timed path (nothing reads it, or only the untimed reset
                # drives it) keeps the IFU's output deadline
                times[key] = period - ifu_output
            notes[key] = "untimed"
            continue
        slowest = max((delay for delay, _, pin in entry["lines"]
                       if "external delay" not in pin), default=0.0)
        if slowest > STAGE_LIMIT:
            times[key] = None
            notes[key] = f"fallback_stage_{slowest:.0f}"
            continue
        found = None
        for unit, entry_time, exit_time in border_times(entry["lines"], entry["slack"], modules):
            if unit != entry["instance"]:
                continue
            value = entry_time if entry["direction"] == "input" else exit_time
            if value is not None:
                found = value
                break
        if found is None:
            fail(f"no border of {key[0]}/{key[1]} on its worst path")
        times[key] = found
        notes[key] = f"slack {entry['slack']:.1f}"

    # An input is never assumed earlier than a port that drives it, nor the IFU's own ports
    by_key = {(entry["instance"], entry["port"]): entry for entry in ports}
    for entry in ports:
        key = (entry["instance"], entry["port"])
        if entry["direction"] != "input" or times[key] is None:
            continue
        for name in entry["conn"]:
            instance, _, port = name.partition("/")
            if instance == "top":
                times[key] = max(times[key], ifu_input)
            elif (instance, port) in by_key and by_key[(instance, port)]["direction"] == "output" \
                    and times[(instance, port)] is not None:
                times[key] = max(times[key], times[(instance, port)])
    for entry in ports:
        key = (entry["instance"], entry["port"])
        if entry["direction"] == "output" and times[key] is not None and \
                any(name.startswith("top/") for name in entry["conn"]):
            times[key] = min(times[key], period - ifu_output)

    # Check the rule on every direct connection
    for entry in ports:
        if entry["direction"] != "output":
            continue
        source = times[(entry["instance"], entry["port"])]
        if source is None:
            continue
        for name in entry["conn"]:
            instance, _, port = name.partition("/")
            sink = (instance, port)
            if sink in by_key and by_key[sink]["direction"] == "input" and \
                    times[sink] is not None and times[sink] < source:
                fail(f"{name} assumed at {times[sink]:.1f} before {entry['instance']}/"
                     f"{entry['port']} delivers at {source:.1f}")

    with open(out_tcl, "w") as tcl:
        tcl.write("# Generated by syn/budget/budgets.py from the worst paths of the whole IFU "
                  "(make budgets).\n")
        tcl.write("# Per unit and port: the time in ps after the clock edge at which an input "
                  "arrives, or by which\n# an output must be valid.\n")
        tcl.write("set port_times {\n")
        for instance, module in sorted(modules.items(), key=lambda item: item[1]):
            tcl.write(f"  {module} {{\n")
            for entry in ports:
                key = (entry["instance"], entry["port"])
                if entry["instance"] != instance or times[key] is None:
                    continue
                tcl.write(f"    {entry['port']} {{{entry['direction']} {times[key]:.0f}}}\n")
            tcl.write("  }\n")
        tcl.write("}\n")

    with open(out_table, "w") as table:
        table.write("unit port direction bits time_ps note\n")
        for entry in ports:
            key = (entry["instance"], entry["port"])
            if times[key] is None:
                table.write(f"{modules[entry['instance']]} {entry['port']} {entry['direction']} "
                            f"{entry['width']} fallback {notes.get(key, 'clock')}\n")
                continue
            table.write(f"{modules[entry['instance']]} {entry['port']} {entry['direction']} "
                        f"{entry['width']} {times[key]:.0f} {notes[key].replace(' ', '_')}\n")


if __name__ == "__main__":
    main()
