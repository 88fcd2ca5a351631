#!/usr/bin/env python3
"""Write a copy of memc_pkg.sv with picture numbers of another width."""

import re
import sys

LINE = re.compile(r"(localparam\s+int\s+unsigned\s+PicWidth\s*=\s*)16(\s*;)")


def main(argv):
    if len(argv) != 3:
        sys.stderr.write("usage: narrow_pkg.py IN OUT WIDTH\n")
        return 2
    source, target, width = argv
    with open(source) as handle:
        text = handle.read()
    text, count = LINE.subn(r"\g<1>" + str(int(width)) + r"\g<2>", text)
    if count != 1:
        sys.stderr.write(source + ": PicWidth = 16 found " + str(count) + " times\n")
        return 1
    with open(target, "w") as handle:
        handle.write(text)
    print(source + ": PicWidth = " + width)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
