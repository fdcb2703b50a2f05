#!/usr/bin/env python3
"""Unpacks a synthesis stage that gatesyn packed, for eqcheck 0.14."""
# A packed stage is a gzip member whose header comment holds the version line
# and whose text starts with //short. Two kinds of line are shortened:
#   ^d0,d1,...  the line before, with d added to each of its numbers (an
#               empty d leaves the number as it was). A number is a run of
#               up to nine digits that is 0 or has no leading zero, so 00 in
#               6'h00 and the ten digits of q$9494031246 stay text.
#   =expr       the next bit of the vector that the line before assigns,
#               assign v[n+1]=expr; where @k in expr stands for v[n+1-k].
# The form is not documented, and this reading of it fits every packed stage
# of the full-size design. Anything that does not fit stops the unpacking.
# A stage only guides the checker and is not believed, so a misread stage
# can leave a proof open but cannot make one pass.

import argparse
import gzip
import re
import struct
import sys

DIGITS = re.compile(r"\d+")
CHAIN = re.compile(r"assign (\S+)\[(\d+)\]=")
BACK = re.compile(r"@(\d+)")


def header_comment(path):
    with open(path, "rb") as stream:
        head = stream.read(1 << 16)
    if head[:2] != b"\x1f\x8b":
        raise ValueError("not a gzip file")
    flags = head[3]
    position = 10
    if flags & 0x04:
        extra_length = struct.unpack("<H", head[position:position + 2])[0]
        position += 2 + extra_length
    if flags & 0x08:
        position = head.index(b"\0", position) + 1
    if flags & 0x10:
        end = head.index(b"\0", position)
        return head[position:end].decode("latin-1")
    return ""


def numbers(line):
    return [match for match in DIGITS.finditer(line)
            if len(match.group()) <= 9 and (match.group() == "0" or match.group()[0] != "0")]


def expand(previous, line, line_number):
    steps = line[1:].split(",")
    matches = numbers(previous)
    if len(steps) > len(matches):
        raise ValueError(f"line {line_number}: {len(steps)} steps for {len(matches)} numbers")
    pieces = []
    last = 0
    for index, match in enumerate(matches):
        pieces.append(previous[last:match.start()])
        value = match.group()
        if index < len(steps) and steps[index] != "":
            if not re.fullmatch(r"-?\d+", steps[index]):
                raise ValueError(f"line {line_number}: step {steps[index]!r} is no number")
            value = int(value) + int(steps[index])
            if value < 0:
                raise ValueError(f"line {line_number}: a number falls below 0")
            value = str(value)
        pieces.append(value)
        last = match.end()
    pieces.append(previous[last:])
    return "".join(pieces)


def chain(previous, line, line_number):
    match = CHAIN.match(previous)
    if not match:
        raise ValueError(f"line {line_number}: the line before assigns no bit")
    vector, index = match.group(1), int(match.group(2)) + 1

    def bit(back):
        offset = int(back.group(1))
        if offset < 1 or offset > index:
            raise ValueError(f"line {line_number}: @{offset} from bit {index}")
        return f"{vector}[{index - offset}]"

    return f"assign {vector}[{index}]={BACK.sub(bit, line[1:])};"


def unpack(source, target):
    comment = header_comment(source)
    with gzip.open(source, "rt", encoding="latin-1", newline="\n") as packed, \
            open(target, "w", encoding="latin-1", newline="\n") as plain:
        first = packed.readline().rstrip("\n")
        if first != "//short":
            raise ValueError(f"first line {first!r}, not //short")
        if comment:
            plain.write(f"// {comment}\n")
        previous = None
        for line_number, line in enumerate(packed, start=2):
            line = line.rstrip("\n")
            if line.startswith("^"):
                if previous is None:
                    raise ValueError(f"line {line_number}: nothing to repeat")
                line = expand(previous, line, line_number)
            elif line.startswith("="):
                if previous is None:
                    raise ValueError(f"line {line_number}: nothing to continue")
                line = chain(previous, line, line_number)
            plain.write(line)
            plain.write("\n")
            previous = line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("packed")
    parser.add_argument("plain")
    arguments = parser.parse_args()
    try:
        unpack(arguments.packed, arguments.plain)
    except (OSError, ValueError, EOFError) as error:
        print(f"unpack_stage: {arguments.packed}: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
