#!/usr/bin/env python3
"""Lists every RTL line of the units that one operator of the fixed list can fault.

Output, one line each, tab separated: unit, class, file, line, operator, old text, new text.
Old and new text are the line without its indentation.
"""
import re
import sys

UNITS = ["lk_hist", "lk_ftq", "lk_btb", "lk_bp_dir", "lk_bp_sel", "lk_ras_ind", "lk_itlb",
         "lk_icache", "lk_align", "lk_dec"]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|"
    r"typedef|input|output|inout|import|module|endmodule|function|task|package|struct|enum|"
    r"interface|modport|automatic|var|const|static)\b")
TYPED_DECLARATION = re.compile(
    r"^([A-Za-z_]\w*::)?[A-Za-z_]\w*_[te](\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[,;=]")
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "we", "flush", "stall", "kill", "squash", "hit", "miss",
    "redirect", "busy", "full", "empty", "state", "count", "ptr", "head", "tail", "req", "ack",
    "grant", "sel", "select", "match", "pending", "fire", "take", "live", "stop", "fault", "err",
    "restart", "done"
}
LVALUE_AT_START = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*)")


def unit_of(name):
    base = name[:-3] if name.endswith(".sv") else name
    for unit in sorted(UNITS, key=len, reverse=True):
        if base == unit or base.startswith(unit + "_"):
            return unit
    return None


def strip_comments(lines):
    """Code part of each line, with comments and string literals blanked."""
    out = []
    in_block = False
    for text in lines:
        code = []
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
                continue
            if text.startswith("//", i):
                break
            if text.startswith("/*", i):
                in_block = True
                i += 2
                continue
            if text[i] == '"':
                end = text.find('"', i + 1)
                end = len(text) - 1 if end < 0 else end
                code.append('"' + " " * (end - i - 1) + '"')
                i = end + 1
                continue
            code.append(text[i])
            i += 1
        out.append("".join(code).rstrip())
    return out


def match_back(code, pos):
    """Start of the lvalue (names, selects and fields) ending just before pos, or None."""
    i = pos
    while i > 0 and code[i - 1] == " ":
        i -= 1
    end = i
    while i > 0:
        if code[i - 1] == "]":
            depth = 0
            j = i - 1
            while j >= 0:
                if code[j] == "]":
                    depth += 1
                elif code[j] == "[":
                    depth -= 1
                    if depth == 0:
                        break
                j -= 1
            if j < 0:
                return None
            i = j
        elif code[i - 1].isalnum() or code[i - 1] in "_.":
            i -= 1
        else:
            break
    if i == end or not (code[i].isalpha() or code[i] == "_"):
        return None
    return i


def assignment_positions(code):
    """Positions of <= used as a nonblocking assignment."""
    found = set()
    for m in re.finditer(r"<=", code):
        if m.start() > 0 and code[m.start() - 1] in "<>!=":
            continue
        start = match_back(code, m.start())
        if start is None:
            continue
        before = code[:start].rstrip()
        if before == "" or before.endswith((")", ":", ";")) or re.search(r"\b(else|begin)$", before):
            found.add(m.start())
    return found


def bracket_depths(code):
    depth = []
    level = 0
    for ch in code:
        if ch == "[":
            level += 1
        depth.append(level)
        if ch == "]":
            level -= 1
    return depth


def find_comparison(code, op, skip):
    for m in re.finditer(re.escape(op), code):
        s, e = m.start(), m.end()
        if s in skip:
            continue
        prev = code[s - 1] if s > 0 else " "
        nxt = code[e] if e < len(code) else " "
        if op == "<" and (prev == "<" or nxt in "<=" ):
            continue
        if op == ">" and (prev in "<>-=" or nxt in ">="):
            continue
        if op in ("<=", ">=") and (prev in "<>=!" or nxt == "="):
            continue
        return s
    return None


def ternary_swap(code):
    depth = bracket_depths(code)
    marks = [i for i, ch in enumerate(code) if ch == "?"]
    if len(marks) != 1 or not code.endswith(";"):
        return None
    q = marks[0]
    colons = [i for i in range(q + 1, len(code)) if code[i] == ":" and depth[i] == 0]
    if len(colons) != 1:
        return None
    c = colons[0]
    first = code[q + 1:c].strip()
    second = code[c + 1:-1].strip()
    for part in (first, second):
        if not part or part.count("(") != part.count(")") or part.count("{") != part.count("}"):
            return None
    if first == second:
        return None
    return code[:q + 1] + " " + second + " : " + first + ";"


def rhs_start(code, skip):
    """Where the expression after an assignment begins, 0 without an assignment."""
    if skip:
        return min(skip) + 2
    m = re.search(r"(?<![=!<>])=(?!=)", code)
    return m.end() if m else 0


def apply_first(code):
    """The first operator of the fixed list that applies: (name, new code) or None."""
    skip = assignment_positions(code)

    def replace(pos, old, new):
        return code[:pos] + new + code[pos + len(old):]

    for op, new in (("==", "!="), ("!=", "==")):
        m = re.search(r"(?<![=!<>])" + re.escape(op) + r"(?!=)", code)
        if m:
            return f"{op} to {new}", replace(m.start(), op, new)
    for op, new in (("&&", "||"), ("||", "&&")):
        pos = code.find(op)
        if pos >= 0:
            return f"{op} to {new}", replace(pos, op, new)
    for op, new in (("<", "<="), ("<=", "<"), (">", ">="), (">=", ">")):
        pos = find_comparison(code, op, skip)
        if pos is not None:
            return f"{op} to {new}", replace(pos, op, new)
    for op, new in ((" + ", " - "), (" - ", " + ")):
        pos = code.find(op)
        if pos >= 0:
            return f"{op.strip()} to {new.strip()}", replace(pos, op, new)
    for op, new in (("1'b1", "1'b0"), ("1'b0", "1'b1")):
        m = re.search(r"(?<![\w'])" + re.escape(op) + r"(?![\w])", code)
        if m:
            return f"{op} to {new}", replace(m.start(), op, new)
    m = re.search(r"!(?!=)", code)
    if m:
        return "drop !", replace(m.start(), "!", "")
    pos = code.find("~")
    if pos >= 0:
        return "drop ~", replace(pos, "~", "")
    swapped = ternary_swap(code)
    if swapped:
        return "swap ?: operands", swapped
    for op, new in ((" & ", " | "), (" | ", " & "), (" ^ ", " | ")):
        pos = code.find(op)
        if pos >= 0:
            return f"{op.strip()} to {new.strip()}", replace(pos, op, new)
    for op, new in (("'1", "'0"), ("'0", "'1")):
        m = re.search(r"(?<![\w'])" + re.escape(op) + r"(?![\w])", code)
        if m:
            return f"{op} to {new}", replace(m.start(), op, new)
    m = re.search(r"(?<![\w'])([2-9]|[1-9]\d+)'b([01_]*[01])(?![\w])", code)
    if m:
        digits = m.group(2)
        flipped = digits[:-1] + ("0" if digits[-1] == "1" else "1")
        old = m.group(0)
        return "flip literal bit 0", replace(m.start(), old, f"{m.group(1)}'b{flipped}")
    rhs = rhs_start(code, skip)
    m = re.compile(r"\[(\d+):(\d+)\]").search(code, rhs)
    if m:
        high, low = int(m.group(1)), int(m.group(2))
        shift = -1 if low > 0 else 1
        return "shift part-select", replace(m.start(), m.group(0), f"[{high + shift}:{low + shift}]")
    m = re.compile(r"\[([A-Za-z_]\w*|\d+)\]").search(code, rhs)
    if m:
        index = m.group(1)
        bumped = str(int(index) + 1) if index.isdigit() else f"{index} + 1"
        return "index +1", replace(m.start(), m.group(0), f"[{bumped}]")
    return None


def control_line(code, lhs):
    if re.search(r"\b(if|case|casez|casex)\b|\?", code):
        return True
    if re.search(r"^[^=]*[^:]:(\s*begin)?$", code):
        return True
    if re.search(r"(<=|=)\s*1'b[01];$", code):
        return True
    if re.search(r"==|!=|&&|\|\||!(?!=)", code):
        return True
    skip = assignment_positions(code)
    if any(find_comparison(code, op, skip) is not None for op in ("<", "<=", ">", ">=")):
        return True
    return bool(lhs) and any(word in CONTROL_WORDS for word in re.split(r"[_.]", lhs.lower()))


def scan(path):
    name = path.split("/")[-1]
    unit = unit_of(name)
    if unit is None:
        return
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    codes = strip_comments(lines)

    skip_depth = 0
    excluded_statement = False
    header_depth = None
    header_module = False
    header_paren = False
    depth = 0
    reset_depth = None
    lhs = ""
    for number, (text, code) in enumerate(zip(lines, codes), start=1):
        stripped = code.strip()

        # Assertions and other simulation-only code
        if re.match(r"`(ifdef|ifndef|elsif|else|endif)\b", stripped):
            if stripped.startswith("`ifndef SYNTHESIS"):
                skip_depth = 1
            elif stripped.startswith(("`ifdef", "`ifndef")) and skip_depth:
                skip_depth += 1
            elif stripped.startswith("`endif") and skip_depth:
                skip_depth -= 1
            continue
        if skip_depth or not stripped or stripped.startswith("`"):
            continue

        # Module and function headers up to their closing semicolon
        if header_depth is None and re.match(r"(module|function|task)\b", stripped):
            header_depth = 0
            header_module = stripped.startswith("module")
            header_paren = False
        if header_depth is not None:
            header_depth += stripped.count("(") - stripped.count(")")
            header_paren = header_paren or "(" in stripped
            done = header_depth <= 0 and stripped.endswith(";")
            if done and (header_paren or not header_module):
                header_depth = None
            continue

        # Declarations, loop headers, instance ports, lint sinks
        starts_statement = not excluded_statement and not lhs
        if starts_statement and (DECLARATION.match(stripped) or TYPED_DECLARATION.match(stripped)):
            excluded_statement = not stripped.endswith(";")
            continue
        if excluded_statement:
            excluded_statement = not stripped.endswith(";")
            continue
        if re.match(r"(for|always_ff|always_comb|always_latch|always|initial|final)\b", stripped):
            continue
        if re.search(r"\bbegin\s*:\s*g_\w+$", stripped):
            continue
        if stripped.startswith(".") or re.match(r"[A-Za-z_]\w*\s*#\s*\(", stripped):
            continue
        if re.search(r"\b(assert|assume|cover)\b|\$", stripped):
            continue

        # Reset branches hold control state only
        in_reset = reset_depth is not None
        opens_reset = re.match(r"(end\s+else\s+)?if\s*\(\s*!i_rst_n\b", stripped)
        for token in re.findall(r"\b(begin|end)\b", stripped):
            if token == "begin":
                if opens_reset and reset_depth is None:
                    reset_depth = depth
                depth += 1
            else:
                depth -= 1
                if reset_depth is not None and depth <= reset_depth:
                    reset_depth = None

        # Statement target, carried over continuation lines
        line_lhs = lhs
        target = re.match(r"^(?:assign\s+)?([A-Za-z_][\w.]*)(?:\s*\[[^=]*?\])*\s*(<=|=)(?!=)",
                          stripped)
        inline = re.search(r"\)\s+([A-Za-z_][\w.]*)(?:\[[^=]*?\])*\s*(<=|=)(?!=)", stripped)
        if target:
            line_lhs = target.group(1)
        elif inline:
            line_lhs = inline.group(1)
        lhs = "" if stripped.endswith((";", "begin", "end")) else line_lhs
        if line_lhs.startswith("unused"):
            continue

        fault = apply_first(code.strip())
        if fault is None:
            continue
        operator, new_code = fault
        old_text = text.strip()
        code_stripped = code.strip()
        if not old_text.startswith(code_stripped):
            continue
        new_text = new_code + old_text[len(code_stripped):]
        control = in_reset or control_line(code_stripped, line_lhs)
        kind = "control" if control else "data"
        print("\t".join([unit, kind, path, str(number), operator, old_text, new_text]))


def main():
    for path in sys.argv[1:]:
        scan(path)


if __name__ == "__main__":
    main()
