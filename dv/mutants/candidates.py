#!/usr/bin/env python3
"""List mutable lines of the RTL files on stdin, one fault each, for draw.sh."""

import re
import sys

# Fixed operator list, tried in this order from a start that rotates with the line number
OPERATORS = [
    ("==", r"==", "!="),
    ("!=", r"!=", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("+", r"(?<=\s)\+(?=\s)", "-"),
    ("-", r"(?<=\s)-(?=\s)", "+"),
    ("<", r"(?<=\s)<(?=\s)", "<="),
    (">", r"(?<=\s)>(?=\s)", ">="),
    ("1'b1", r"1'b1", "1'b0"),
    ("1'b0", r"1'b0", "1'b1"),
    ("~", r"~(?=[\w(])", ""),
    ("!", r"!(?=[\w(])", ""),
    ("index", r"\[(\w+)\]", None),
    ("hold", r"^(\s*)([\w.\[\]]+)\s*<=\s*(.+);", None),
]


def mutate(line, start):
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if name == "hold":
            match = re.match(pattern, line)
            if match and match.group(3).strip() != match.group(2):
                return f"{match.group(1)}{match.group(2)} <= {match.group(2)};"
            continue
        if name == "index":
            match = re.search(pattern, line)
            if match and not match.group(1).isdigit() and "logic" not in line:
                return line[:match.start()] + f"[{match.group(1)} + 1]" + line[match.end():]
            continue
        match = re.search(pattern, line)
        if match:
            return line[:match.start()] + replacement + line[match.end():]
    return None


# Units by folder, the trigger throttle with the registers, and the top level's reset
# synchronizer and trigger register with the common cells
UNITS = {
    "rtl/rx": "rx",
    "rtl/filter": "filter",
    "rtl/event": "event",
    "rtl/buffer": "buffer",
    "rtl/uplink": "uplink",
    "rtl/regs": "regs",
    "rtl/gld_trigger_throttle.sv": "regs",
    "rtl/common": "common",
    "rtl/mem": "common",
    "rtl/gld_glue.sv": "common",
}


def unit_of(path):
    for prefix, unit in UNITS.items():
        if path == prefix or path.startswith(prefix + "/"):
            return unit
    sys.exit(f"{path} belongs to no unit")


def main():
    drawn = set()
    with open(sys.argv[1]) as table:
        for row in table:
            fields = row.rstrip("\n").split("\t")
            # Rows taken out of the table stay as comments and are not drawn again
            ident = fields[0].lstrip("# ")
            if len(fields) >= 3 and re.fullmatch(r"M\d+", ident):
                drawn.add((fields[1], fields[2]))

    for path in (p.strip() for p in sys.stdin if p.strip()):
        unit = unit_of(path)
        depth = 0
        in_block = False
        in_checks = False
        in_assert = False
        for number, raw in enumerate(open(path).read().splitlines(), 1):
            code = re.sub(r"/\*.*?\*/", "", raw.split("//", 1)[0]).rstrip()

            # Assertions are checks, not design: skip the simulation-only
            # block and every assert statement up to its semicolon
            if re.match(r"\s*`ifndef\s+SYNTHESIS\b", code):
                in_checks = True
            if in_checks:
                in_checks = not re.match(r"\s*`endif\b", code)
                continue
            if re.search(r"\bassert\b", code):
                in_assert = True
            if in_assert:
                in_assert = not code.endswith(";")
                continue
            if re.search(r"\balways_(ff|comb)\b", code):
                in_block = True
                depth = 0
            words = re.findall(r"\b(begin|end|case|endcase)\b", code)
            opened = depth
            for word in words:
                depth += 1 if word in ("begin", "case") else -1
            if not code.strip() or code.strip().startswith(("localparam", "parameter", "`", "$")):
                continue
            is_control = in_block and bool(re.search(r"<=|=|\bif\b|\bcase\b", code))
            if in_block and depth <= 0 and opened > 0:
                in_block = False
            if (path, str(number)) in drawn:
                continue
            if re.match(r"\s*(input|output|module|import|typedef|logic|end|begin)\b", code):
                continue
            new = mutate(code, number)
            if new is None or new == code:
                continue
            pool = "control" if is_control else "datapath"
            print(f"{pool}\t{path}\t{number}\t{code.strip()}\t{new.strip()}\t{unit}")


if __name__ == "__main__":
    main()
