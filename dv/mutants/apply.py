#!/usr/bin/env python3
"""Replace one drawn line by its mutant; the line may have moved since the draw."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
matches = [i for i, text in enumerate(lines) if text.strip() == old]
if not matches:
    sys.exit(1)
index = min(matches, key=lambda i: abs(i + 1 - number))
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
