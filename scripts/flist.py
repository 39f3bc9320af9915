#!/usr/bin/env python3
"""Print the source files of a Verilator/slang file list, one absolute path a line.

-F lists are followed with paths relative to the list's folder; +incdir and
other options are skipped.
"""
import os
import sys


def expand(path, out):
    base = os.path.dirname(os.path.abspath(path))
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] in ("-F", "-f"):
                expand(os.path.join(base, words[1]), out)
            elif not line.startswith(("+", "-")):
                out.append(os.path.join(base, line))


files = []
for name in sys.argv[1:]:
    expand(name, files)
print(" ".join(files))
