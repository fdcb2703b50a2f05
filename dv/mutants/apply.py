#!/usr/bin/env python3
"""Apply one mutant row to a copy of its RTL file and print the line it went to."""

import re
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")


def code(n):
    return re.sub(r"/\*.*?\*/", "", lines[n - 1].split("//", 1)[0]).strip()


# Edits above the line may have moved it, so the nearest line within 50 that
# holds the old text alone stands in. No such line, or a tie, is an error.
if number <= len(lines) and code(number) == old:
    found = number
else:
    near = sorted((abs(n - number), n) for n in range(max(1, number - 50), min(len(lines), number + 50) + 1)
                  if code(n) == old)
    if not near or (len(near) > 1 and near[0][0] == near[1][0]):
        sys.exit(1)
    found = near[0][1]
lines[found - 1] = lines[found - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
print(found)
